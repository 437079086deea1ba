[gold]
read_slang --single-unit -U SYNTHESIS -I @ROOT@/rtl @ROOT@/dv/mutants/proofs/no_asserts.svh @ROOT@/rtl/mvu_pkg.sv @ROOT@/rtl/mvu_seq_sb.sv @ROOT@/dv/mutants/proofs/seq_sb_verdict.sv --top seq_sb_verdict
prep -top seq_sb_verdict
flatten

[gate]
read_slang --single-unit -U SYNTHESIS -I @ROOT@/rtl @ROOT@/dv/mutants/proofs/no_asserts.svh @ROOT@/rtl/mvu_pkg.sv @MUTANT@ @ROOT@/dv/mutants/proofs/seq_sb_verdict.sv --top seq_sb_verdict
prep -top seq_sb_verdict
flatten

# Cut only at the registers and the ports, to keep the partitions few
[match *]
gold-match u_sb.*_q
gold-nomatch u_sb.*
gold-nomatch rq_ready
gold-nomatch vrf_rq*

# The outputs share logic, so they go into one partition to keep it uncut
[collect *]
group check_*

[strategy sby]
use sby
depth 2
engine smtbmc
