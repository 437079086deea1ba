+incdir+rtl
dv/unit/issue/lint.vlt
rtl/mvu_pkg.sv
rtl/mvu_issue_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_issue_optable.sv
rtl/mvu_issue_decode.sv
rtl/mvu_issue_resolve.sv
rtl/mvu_issue_retire.sv
rtl/mvu_issue.sv
+incdir+dv/formal
dv/formal/mvu_fifo_check.sv
dv/formal/mvu_fifo_bind.sv
dv/formal/mvu_issue_retire_check.sv
dv/formal/mvu_issue_retire_bind.sv
dv/tb_coverage_reset.sv
dv/unit/issue/issue_bench.sv
dv/unit/issue/tb_issue.sv
