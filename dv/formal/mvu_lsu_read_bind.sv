// Burst model bound into the read side of the load path
bind mvu_lsu_load_read mvu_lsu_read_check #(
    .ROB_DEPTH(ROB_DEPTH),
    .MAX_BEATS(MAX_BEATS),
    .BEAT_W   (BEAT_W)
) u_read_check (
    .*
);
