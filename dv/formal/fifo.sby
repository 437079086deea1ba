[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_fifo.sv mvu_fifo_check.sv mvu_fifo_bind.sv fifo_top.sv --top fifo_top -G DEPTH=3
depth4: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_fifo.sv mvu_fifo_check.sv mvu_fifo_bind.sv fifo_top.sv --top fifo_top -G DEPTH=4
prep -top fifo_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_fifo.sv
mvu_formal.svh
mvu_fifo_check.sv
mvu_fifo_bind.sv
fifo_top.sv
