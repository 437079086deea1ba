# Bounded check of the load side's rings (sby -f load.sby bmc, from a build folder with -d)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . mvu_pkg.sv mvu_fifo.sv mvu_ram_1r1w.sv mvu_lsu_load_read.sv mvu_lsu_load_merge.sv mvu_lsu_load.sv fv_load.sv --top fv_load
prep -top fv_load

[files]
../../../../rtl/mvu_assert.svh
../../../../rtl/mvu_pkg.sv
../../../../rtl/mvu_fifo.sv
../../../../rtl/mvu_ram_1r1w.sv
../../../../rtl/mvu_lsu_load_read.sv
../../../../rtl/mvu_lsu_load_merge.sv
../../../../rtl/mvu_lsu_load.sv
fv_load.sv
