[tasks]
depth3 prove
depth4 prove
cover3 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
depth3: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_fifo.sv mvu_fifo_check.sv mvu_fifo_bind.sv fifo_top.sv --top fifo_top -G DEPTH=3
depth4: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_fifo.sv mvu_fifo_check.sv mvu_fifo_bind.sv fifo_top.sv --top fifo_top -G DEPTH=4
cover3: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_fifo.sv mvu_fifo_check.sv mvu_fifo_bind.sv fifo_top.sv --top fifo_top -G DEPTH=3
prep -top fifo_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_fifo.sv
mvu_formal.svh
mvu_fifo_check.sv
mvu_fifo_bind.sv
fifo_top.sv
