+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_seq_sb.sv
rtl/mvu_seq.sv
+incdir+dv/formal
dv/formal/mvu_seq_check.sv
dv/formal/mvu_seq_bind.sv
dv/tb_coverage_reset.sv
dv/unit/seq/tb_seq.sv
