+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_ialu_lane.sv
rtl/mvu_ialu.sv
dv/unit/ialu/ialu_ref_pkg.sv
dv/tb_coverage_reset.sv
dv/unit/ialu/tb_ialu.sv
