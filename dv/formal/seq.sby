[tasks]
state
claims
cover

[options]
state: mode prove
state: depth 1
claims: mode prove
claims: depth 1
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
state: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_seq_sb.sv mvu_seq.sv mvu_seq_check.sv mvu_seq_bind.sv seq_top.sv --top seq_top
claims: read_slang --single-unit -D SYNTHESIS -D FORMAL -D SEQ_CLAIMS -I . mvu_pkg.sv mvu_seq_sb.sv mvu_seq.sv mvu_seq_check.sv mvu_seq_bind.sv seq_top.sv --top seq_top
cover: read_slang --single-unit -D SYNTHESIS -D FORMAL -D SEQ_CLAIMS -I . mvu_pkg.sv mvu_seq_sb.sv mvu_seq.sv mvu_seq_check.sv mvu_seq_bind.sv seq_top.sv --top seq_top
prep -top seq_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_seq_sb.sv
../../rtl/mvu_seq.sv
mvu_formal.svh
mvu_seq_check.sv
mvu_seq_bind.sv
seq_top.sv
