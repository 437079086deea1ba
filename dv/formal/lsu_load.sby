[tasks]
bmc
cover
bmc_seg_full
cover_seg_full

[options]
# Cover traces are kept only as witness files, because their VCD takes
# minutes to write
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 11
cover: vcd off
bmc_seg_full: mode bmc
bmc_seg_full: depth 14
cover_seg_full: mode cover
cover_seg_full: depth 14
cover_seg_full: vcd off

[engines]
smtbmc bitwuzla

[script]
# Four read ids instead of 32, as in the read-side proof, two runs in the
# ring, four buffer slots and bursts of two beats. Segment loads alone need
# four more cycles, so their tasks take two ids, two buffer slots and runs
# of up to 32 bytes.
bmc: !sed 's/AXI_ID_W = 5;/AXI_ID_W = 2;/' mvu_pkg.sv > mvu_pkg_small.sv
cover: !sed 's/AXI_ID_W = 5;/AXI_ID_W = 2;/' mvu_pkg.sv > mvu_pkg_small.sv
bmc_seg_full: !sed 's/AXI_ID_W = 5;/AXI_ID_W = 1;/' mvu_pkg.sv > mvu_pkg_small.sv
cover_seg_full: !sed 's/AXI_ID_W = 5;/AXI_ID_W = 1;/' mvu_pkg.sv > mvu_pkg_small.sv
bmc: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_small.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_load_merge.sv mvu_lsu_load.sv mvu_lsu_load_check.sv lsu_load_top.sv --top lsu_load_top -G RUN_DEPTH=2 -G ROB_DEPTH=4 -G MAX_BEATS=2
cover: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_small.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_load_merge.sv mvu_lsu_load.sv mvu_lsu_load_check.sv lsu_load_top.sv --top lsu_load_top -G RUN_DEPTH=2 -G ROB_DEPTH=4 -G MAX_BEATS=2
bmc_seg_full: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_small.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_load_merge.sv mvu_lsu_load.sv mvu_lsu_load_check.sv lsu_load_top.sv --top lsu_load_top -G RUN_DEPTH=2 -G ROB_DEPTH=2 -G MAX_BEATS=2 -G SEGMENT_ONLY=1 -G RUN_BYTES=32
cover_seg_full: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_small.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_load_merge.sv mvu_lsu_load.sv mvu_lsu_load_check.sv lsu_load_top.sv --top lsu_load_top -G RUN_DEPTH=2 -G ROB_DEPTH=2 -G MAX_BEATS=2 -G SEGMENT_ONLY=1 -G RUN_BYTES=32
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
