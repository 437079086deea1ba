[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
# Four read ids instead of 32, so the id table is small enough to prove
!sed 's/AXI_ID_W = 5;/AXI_ID_W = 2;/' mvu_pkg.sv > mvu_pkg_small.sv
read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_small.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_read_check.sv mvu_lsu_read_bind.sv lsu_read_top.sv --top lsu_read_top
prep -top lsu_read_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_ram_1r1w.sv
../../rtl/mvu_lsu_load_read.sv
mvu_formal.svh
mvu_lsu_read_check.sv
mvu_lsu_read_bind.sv
lsu_read_top.sv
