// Write channel checks bound into the store side; the testbench holds no watched byte
bind mvu_lsu_store mvu_lsu_store_check #(
    .LINE_W(PADDR_W - 5),
    .WATCH (1'b0)
) u_store_check (
    .watch_pick_i  (1'b0),
    .watch_addr_i  ('0),
    .watch_byte_i  ('0),
    .watch_data_i  ('0),
    .watch_elem_i  ('0),
    .watch_active_i(1'b0),
    .*
);
