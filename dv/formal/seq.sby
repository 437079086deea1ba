[tasks]
state small invariants prove
claims small claims prove
cover small claims witness
cover_buffer small buffer witness
state_full full invariants prove
claims_full full claims prove

[options]
prove: mode prove
prove: depth 1
witness: mode cover
witness: depth 8

[engines]
smtbmc bitwuzla

[script]
# Four slots and eight registers (16 groups), or the shipped sizes
small: !sed -e 's/NUM_SLOTS = 8;/NUM_SLOTS = 4;/' -e 's/NUM_VREGS = 32;/NUM_VREGS = 8;/' mvu_pkg.sv > mvu_pkg_run.sv
full: !cp mvu_pkg.sv mvu_pkg_run.sv
invariants: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg_run.sv mvu_seq_sb.sv mvu_seq.sv mvu_seq_check.sv mvu_seq_bind.sv seq_top.sv --top seq_top
claims: read_slang --single-unit -D SYNTHESIS -D FORMAL -D SEQ_CLAIMS -I . mvu_pkg_run.sv mvu_seq_sb.sv mvu_seq.sv mvu_seq_check.sv mvu_seq_bind.sv seq_top.sv --top seq_top
buffer: read_slang --single-unit -D SYNTHESIS -D FORMAL -D SEQ_CLAIMS -D SEQ_BUFFER_COVER -I . mvu_pkg_run.sv mvu_seq_sb.sv mvu_seq.sv mvu_seq_check.sv mvu_seq_bind.sv seq_top.sv --top seq_top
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
