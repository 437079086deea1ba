+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_imul_tree.sv
rtl/mvu_imul_lane.sv
rtl/mvu_imul_div.sv
rtl/mvu_imul.sv
dv/tb_coverage_reset.sv
dv/unit/imul/imul_ref_pkg.sv
dv/unit/imul/tb_imul.sv
