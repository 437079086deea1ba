[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
# Two runs in the ring and bursts of two beats
read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_store_beat.sv mvu_lsu_store.sv mvu_lsu_store_check.sv lsu_store_top.sv --top lsu_store_top -G RUN_DEPTH=2 -G MAX_BEATS=2
prep -top lsu_store_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_fifo.sv
../../rtl/mvu_ram_1r1w.sv
../../rtl/mvu_lsu_store_beat.sv
../../rtl/mvu_lsu_store.sv
mvu_formal.svh
mvu_lsu_store_check.sv
lsu_store_top.sv
