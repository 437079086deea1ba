+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_perm_pkg.sv
rtl/mvu_lzc.sv
rtl/mvu_perm_fadd.sv
rtl/mvu_perm_fwiden.sv
dv/tb_coverage_reset.sv
dv/unit/perm_fadd/tb_perm_fadd.sv
