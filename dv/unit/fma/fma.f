+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_fma_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_ram_1r1w.sv
rtl/mvu_lzc.sv
rtl/mvu_fma_csa.sv
rtl/mvu_fma_front.sv
rtl/mvu_fma_core.sv
rtl/mvu_fma_lane.sv
rtl/mvu_fma_wb.sv
rtl/mvu_fma.sv
dv/tb_coverage_reset.sv
dv/unit/fma/tb_fma.sv
