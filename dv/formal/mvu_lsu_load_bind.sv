// Register write checks bound into the load side; the testbench memory holds no watched byte
bind mvu_lsu_load mvu_lsu_load_check #(
    .WATCH(1'b0)
) u_load_check (
    .watch_pick_i  (1'b0),
    .watch_byte_i  ('0),
    .watch_addr_i  ('0),
    .watch_data_i  ('0),
    .watch_elem_i  ('0),
    .watch_active_i(1'b0),
    .*
);
