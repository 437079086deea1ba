// Reference queue bound into every mvu_fifo
bind mvu_fifo mvu_fifo_check #(
    .DEPTH (DEPTH),
    .WIDTH($bits(data_t))
) u_fifo_check (
    .*
);
