+incdir+dv/ref
+incdir+dv/top/top
-f rtl/mvu_top.f
dv/ref/mvu_ref_fp_pkg.sv
dv/ref/mvu_ref_pkg.sv
dv/top/mvu_tb_pkg.sv
dv/top/tb_core.sv
dv/top/tb_tlb.sv
dv/top/tb_axi_mem.sv
dv/top/tb_port_checks.sv
dv/top/tb_commit_checks.sv
dv/tb_coverage_reset.sv
dv/top/top/tb_top.sv
dv/top/top/tb_top_cover.sv
