+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_ram_1r1w.sv
rtl/mvu_lsu_addr_elem.sv
rtl/mvu_lsu_addr_walk.sv
rtl/mvu_lsu_addr_send.sv
rtl/mvu_lsu_addr.sv
rtl/mvu_lsu_load_read.sv
rtl/mvu_lsu_load_merge.sv
rtl/mvu_lsu_load.sv
rtl/mvu_lsu_store_beat.sv
rtl/mvu_lsu_store.sv
rtl/mvu_lsu_data_skid.sv
rtl/mvu_lsu_data.sv
+incdir+dv/formal
dv/formal/mvu_fifo_check.sv
dv/formal/mvu_fifo_bind.sv
dv/formal/mvu_lsu_read_check.sv
dv/formal/mvu_lsu_read_bind.sv
dv/formal/mvu_lsu_load_check.sv
dv/formal/mvu_lsu_load_bind.sv
dv/formal/mvu_lsu_store_check.sv
dv/formal/mvu_lsu_store_bind.sv
dv/tb_coverage_reset.sv
dv/unit/lsu/tb_lsu.sv
