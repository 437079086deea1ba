+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_fdiv_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_lzc.sv
rtl/mvu_fdiv_est_table.sv
rtl/mvu_fdiv_elem.sv
rtl/mvu_fdiv_iter.sv
rtl/mvu_fdiv_lane.sv
rtl/mvu_fdiv.sv
dv/ref/mvu_ref_fp_pkg.sv
dv/tb_coverage_reset.sv
dv/unit/fdiv/tb_fdiv.sv
