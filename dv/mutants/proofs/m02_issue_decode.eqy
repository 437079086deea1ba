[gold]
read_slang --single-unit -U SYNTHESIS -I @ROOT@/rtl @ROOT@/dv/mutants/proofs/no_asserts.svh @ROOT@/rtl/mvu_pkg.sv @ROOT@/rtl/mvu_issue_pkg.sv @ROOT@/rtl/mvu_issue_optable.sv @ROOT@/rtl/mvu_issue_decode.sv --top mvu_issue_decode
prep -top mvu_issue_decode
flatten

[gate]
read_slang --single-unit -U SYNTHESIS -I @ROOT@/rtl @ROOT@/dv/mutants/proofs/no_asserts.svh @ROOT@/rtl/mvu_pkg.sv @ROOT@/rtl/mvu_issue_pkg.sv @ROOT@/rtl/mvu_issue_optable.sv @MUTANT@ --top mvu_issue_decode
prep -top mvu_issue_decode
flatten

[strategy sby]
use sby
depth 2
engine smtbmc
