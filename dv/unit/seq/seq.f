+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_seq_sb.sv
rtl/mvu_seq.sv
dv/unit/seq/tb_seq.sv
