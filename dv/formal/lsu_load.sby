[tasks]
bmc
cover_full

[options]
bmc: mode bmc
bmc: depth 10
cover_full: mode cover
cover_full: depth 11

[engines]
smtbmc bitwuzla

[script]
# Four read ids instead of 32, as in the read-side proof, two runs in the
# ring, four buffer slots and bursts of two beats
!sed 's/AXI_ID_W = 5;/AXI_ID_W = 2;/' mvu_pkg.sv > mvu_pkg_small.sv
read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_small.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_load_merge.sv mvu_lsu_load.sv mvu_lsu_load_check.sv lsu_load_top.sv --top lsu_load_top -G RUN_DEPTH=2 -G ROB_DEPTH=4 -G MAX_BEATS=2
prep -top lsu_load_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_fifo.sv
../../rtl/mvu_ram_1r1w.sv
../../rtl/mvu_lsu_load_read.sv
../../rtl/mvu_lsu_load_merge.sv
../../rtl/mvu_lsu_load.sv
mvu_formal.svh
mvu_lsu_load_check.sv
lsu_load_top.sv
