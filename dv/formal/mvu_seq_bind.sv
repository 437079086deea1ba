// Slot model bound into mvu_seq
bind mvu_seq mvu_seq_check u_seq_check (
    .sb_unwritten_q  (u_sb.unwritten_q),
    .sb_reading_q    (u_sb.reading_q),
    .sb_write_block_q(u_sb.write_block_q),
    .sb_read_block_q (u_sb.read_block_q),
    .sb_hold_reads_q (u_sb.hold_reads_q),
    .*
);
