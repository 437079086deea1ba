[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_issue_pkg.sv mvu_issue_retire.sv mvu_issue_retire_check.sv mvu_issue_retire_bind.sv retire_top.sv --top retire_top
prep -top retire_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_issue_pkg.sv
../../rtl/mvu_issue_retire.sv
mvu_formal.svh
mvu_issue_retire_check.sv
mvu_issue_retire_bind.sv
retire_top.sv
