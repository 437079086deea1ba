// Load writes and store bursts against the commit pointer, bound into mvu_top

module tb_commit_checks
  import mvu_pkg::*;
  import mvu_tb_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input slot_info_t  slot_info_i[NUM_SLOTS],
  input commit_ptr_t commit_ptr_i,
  input flush_t      flush_i,
  input logic        lsu_disp_valid_i,
  input logic        lsu_disp_ready_i,
  input disp_t       lsu_disp_i,
  input logic        txn_valid_i,
  input logic        txn_ready_i,
  input mem_txn_t    txn_i,
  input logic        load_wr_valid_i,
  input logic        load_wr_ready_i,
  input wr_req_t     load_wr_i,
  input logic        axi_aw_valid_i,
  input logic        axi_aw_ready_i,
  input axi_aw_t     axi_aw_i,
  input logic        axi_w_valid_i,
  input logic        axi_w_ready_i,
  input axi_w_t      axi_w_i
);

  localparam int unsigned RunDepth = 64;
  localparam int unsigned BurstDepth = 32;

  typedef logic [PADDR_W-6:0] line_t;
  typedef logic [$clog2(RunDepth):0] run_ptr_t;
  typedef logic [$clog2(BurstDepth):0] burst_ptr_t;

  // Slots in the order the address unit took them
  logic [NUM_SLOTS-1:0] issued_q;
  logic [NUM_SLOTS-1:0] killed_q;
  logic [NUM_SLOTS-1:0] moved_q;
  longint unsigned      order_q[NUM_SLOTS];
  longint unsigned      order_next_q;
  int unsigned          elem_bytes_q[NUM_SLOTS];
  int unsigned          fields_q[NUM_SLOTS];

  // Bytes each slot has moved, distinct register bytes for a load
  logic [GROUP_BYTES-1:0] written_q[NUM_SLOTS][NUM_GROUPS];
  int unsigned            moved_bytes_q[NUM_SLOTS];

  // Store runs in the data unit. AW and W carry no slot, so we take the
  // slot of each burst from the runs, whose bursts leave in run order.
  logic [SLOT_W-1:0] run_slot_q[RunDepth];
  line_t             run_first_q[RunDepth];
  line_t             run_last_q[RunDepth];
  logic              run_dead_q[RunDepth];
  run_ptr_t          run_head_q;
  run_ptr_t          run_tail_q;
  logic              run_started_q;
  run_ptr_t          run_started_at_q;
  line_t             run_next_q;

  // Bursts presented on AW whose beats are not all sent
  logic [SLOT_W-1:0] burst_slot_q[BurstDepth];
  int unsigned       burst_beats_q[BurstDepth];
  burst_ptr_t        burst_head_q;
  burst_ptr_t        burst_tail_q;
  int unsigned       beats_sent_q;
  logic              aw_wait_q;
  logic [SLOT_W-1:0] aw_slot_q;
  logic              aw_matched_q;

  // Pre-pass state of every slot
  logic [NUM_SLOTS-1:0] open;
  logic [NUM_SLOTS-1:0] limited;
  int unsigned          limit[NUM_SLOTS];

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      open[slot] = slot_info_i[slot].valid && issued_q[slot] &&
                   (!slot_info_i[slot].prepass_done ||
                    (slot_info_i[slot].fault && !killed_q[slot]));
      limited[slot] = slot_info_i[slot].valid && issued_q[slot] &&
                      (slot_info_i[slot].fault || slot_info_i[slot].trim);
      limit[slot] = (int'(slot_info_i[slot].elem) * fields_q[slot] + fields_q[slot] - 1) *
                    elem_bytes_q[slot];
    end
  end

  // The oldest open slot older than a moving slot, or -1
  function automatic int blocker(input logic [SLOT_W-1:0] mover);
    int found = -1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (open[slot] && order_q[slot] < order_q[mover] &&
          (found < 0 || order_q[slot] < order_q[found])) begin
        found = slot;
      end
    end
    return found;
  endfunction

  function automatic logic pointer_moves(input logic [SLOT_W-1:0] mover);
    return !open[mover] ||
           (commit_ptr_i.valid && commit_ptr_i.slot == mover && commit_ptr_i.committed);
  endfunction

  function automatic logic flushed(input logic [SLOT_W-1:0] mover);
    return flush_i.valid && flush_i.slots[mover];
  endfunction

  function automatic logic allowed(input logic [SLOT_W-1:0] mover);
    return slot_info_i[mover].valid && issued_q[mover] && blocker(mover) < 0 &&
           pointer_moves(mover) && !flushed(mover);
  endfunction

  function automatic string why(input logic [SLOT_W-1:0] mover);
    int older = blocker(mover);
    if (!slot_info_i[mover].valid || !issued_q[mover]) begin
      return "the slot holds no memory instruction";
    end
    if (older >= 0) begin
      return $sformatf("older memory slot %0d has not cleared its pre-pass", older);
    end
    if (!pointer_moves(mover)) begin
      return $sformatf({"its own pre-pass is open and the commit pointer (valid %0d, slot %0d, ",
                        "committed %0d) does not count it committed"},
                       commit_ptr_i.valid, commit_ptr_i.slot, commit_ptr_i.committed);
    end
    return "the same cycle's flush removes the slot";
  endfunction

  // Slot of the AW and of the W beat presented in this cycle
  logic              load_wr;
  logic              aw_new;
  logic              aw_matched;
  logic              aw_run_done;
  logic [SLOT_W-1:0] aw_slot;
  line_t             aw_first;
  line_t             aw_end;
  logic              run_found;
  run_ptr_t          run_at;
  logic              w_known;
  logic              w_fire;
  logic              w_new_burst;
  logic [SLOT_W-1:0] w_slot;
  logic              w_last_expected;
  int unsigned       load_new_bytes;
  int unsigned       moved_bytes[NUM_SLOTS];

  assign load_wr = load_wr_valid_i && load_wr_ready_i;
  assign aw_new = axi_aw_valid_i && !aw_wait_q;
  assign aw_first = line_t'(axi_aw_i.addr >> 5);
  assign aw_end = aw_first + line_t'(axi_aw_i.len);
  assign w_fire = axi_w_valid_i && axi_w_ready_i;

  always_comb begin
    // First live run
    run_found = 1'b0;
    run_at = run_tail_q;
    for (int index = 0; index < RunDepth; index++) begin
      automatic run_ptr_t at = run_head_q + run_ptr_t'(index);
      if (!run_found && run_ptr_t'(index) < run_tail_q - run_head_q &&
          !run_dead_q[at[$clog2(RunDepth)-1:0]]) begin
        run_found = 1'b1;
        run_at = at;
      end
    end

    aw_slot = aw_slot_q;
    aw_matched = aw_matched_q;
    aw_run_done = 1'b0;
    if (aw_new) begin
      automatic int unsigned entry = int'(run_at[$clog2(RunDepth)-1:0]);
      automatic line_t expected;
      expected = (run_started_q && run_started_at_q == run_at) ? run_next_q : run_first_q[entry];
      aw_slot = run_slot_q[entry];
      aw_matched = run_found && aw_first == expected && aw_end <= run_last_q[entry];
      aw_run_done = aw_end == run_last_q[entry];
    end

    w_known = 1'b1;
    w_new_burst = 1'b0;
    w_slot = '0;
    w_last_expected = 1'b0;
    if (burst_head_q != burst_tail_q) begin
      automatic int unsigned entry = int'(burst_head_q[$clog2(BurstDepth)-1:0]);
      w_slot = burst_slot_q[entry];
      w_last_expected = beats_sent_q + 1 == burst_beats_q[entry];
    end else if (aw_new && aw_matched) begin
      w_new_burst = 1'b1;
      w_slot = aw_slot;
      w_last_expected = axi_aw_i.len == '0;
    end else begin
      w_known = 1'b0;
    end

    load_new_bytes = $countones(load_wr_i.be & ~written_q[load_wr_i.slot][load_wr_i.group]);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      moved_bytes[slot] = moved_bytes_q[slot];
      if (load_wr && load_wr_i.slot == SLOT_W'(slot)) begin
        moved_bytes[slot] += load_new_bytes;
      end
      if (w_fire && w_known && w_slot == SLOT_W'(slot)) begin
        moved_bytes[slot] += $countones(axi_w_i.strb);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      killed_q <= '0;
      moved_q <= '0;
      order_next_q <= 0;
      run_head_q <= '0;
      run_tail_q <= '0;
      run_started_q <= 1'b0;
      run_started_at_q <= '0;
      run_next_q <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      beats_sent_q <= 0;
      aw_wait_q <= 1'b0;
      aw_slot_q <= '0;
      aw_matched_q <= 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        order_q[slot] <= 0;
        moved_bytes_q[slot] <= 0;
      end
    end else begin
      // Slot life
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (!slot_info_i[slot].valid) begin
          issued_q[slot] <= 1'b0;
          killed_q[slot] <= 1'b0;
          moved_q[slot] <= 1'b0;
        end else if (flush_i.valid) begin
          killed_q[slot] <= 1'b1;
        end
        moved_bytes_q[slot] <= moved_bytes[slot];
      end

      if (lsu_disp_valid_i && lsu_disp_ready_i) begin
        issued_q[lsu_disp_i.slot] <= 1'b1;
        killed_q[lsu_disp_i.slot] <= 1'b0;
        moved_q[lsu_disp_i.slot] <= 1'b0;
        order_q[lsu_disp_i.slot] <= order_next_q;
        order_next_q <= order_next_q + 1;
        elem_bytes_q[lsu_disp_i.slot] <= sew_bits(lsu_disp_i.uop.eew_d) / 8;
        fields_q[lsu_disp_i.slot] <=
            (lsu_disp_i.uop.mem.mop == MOP_UNIT && lsu_disp_i.uop.mem.umop == UMOP_WHOLE) ? 1 :
            int'(lsu_disp_i.uop.mem.nf) + 1;
        moved_bytes_q[lsu_disp_i.slot] <= 0;
        for (int group = 0; group < NUM_GROUPS; group++) begin
          written_q[lsu_disp_i.slot][group] <= '0;
        end
      end

      if (load_wr) begin
        moved_q[load_wr_i.slot] <= 1'b1;
        written_q[load_wr_i.slot][load_wr_i.group] <=
            written_q[load_wr_i.slot][load_wr_i.group] | load_wr_i.be;
      end

      // Store runs, which die with their slot at a flush. The entry taken in
      // this cycle may still hold the slot of an old run, so the flush marks
      // entries before the new run is written.
      if (flush_i.valid) begin
        for (int entry = 0; entry < RunDepth; entry++) begin
          if (flush_i.slots[run_slot_q[entry]]) run_dead_q[entry] <= 1'b1;
        end
      end
      if (txn_valid_i && txn_ready_i && txn_i.store && txn_i.nbytes != '0) begin
        automatic int unsigned entry = int'(run_tail_q[$clog2(RunDepth)-1:0]);
        run_slot_q[entry] <= txn_i.slot;
        run_first_q[entry] <= line_t'(txn_i.addr >> 5);
        run_last_q[entry] <= line_t'((txn_i.addr + PADDR_W'(txn_i.nbytes) - 1) >> 5);
        run_dead_q[entry] <= flushed(txn_i.slot);
        run_tail_q <= run_tail_q + 1'b1;
      end

      // Bursts in run order
      aw_wait_q <= axi_aw_valid_i && !axi_aw_ready_i;
      aw_slot_q <= aw_slot;
      aw_matched_q <= aw_matched;
      run_head_q <= run_at;
      if (aw_new && aw_matched) begin
        moved_q[aw_slot] <= 1'b1;
        if (aw_run_done) begin
          run_head_q <= run_at + 1'b1;
          run_started_q <= 1'b0;
        end else begin
          run_started_q <= 1'b1;
          run_started_at_q <= run_at;
          run_next_q <= aw_end + 1'b1;
        end
        // A one-beat burst whose beat goes with it is done at once
        if (!(w_fire && w_new_burst && w_last_expected)) begin
          burst_slot_q[burst_tail_q[$clog2(BurstDepth)-1:0]] <= aw_slot;
          burst_beats_q[burst_tail_q[$clog2(BurstDepth)-1:0]] <= int'(axi_aw_i.len) + 1;
          burst_tail_q <= burst_tail_q + 1'b1;
        end
      end
      if (w_fire && w_known) begin
        moved_q[w_slot] <= 1'b1;
        if (w_last_expected) begin
          beats_sent_q <= 0;
          if (!w_new_burst) burst_head_q <= burst_head_q + 1'b1;
        end else begin
          beats_sent_q <= beats_sent_q + 1;
        end
      end
    end
  end

  // Load register writes
  load_write_commit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_wr |-> allowed(load_wr_i.slot))
    else env.fail($sformatf("load of slot %0d wrote group %0d, but %s",
                            load_wr_i.slot, load_wr_i.group, why(load_wr_i.slot)));

  // Store bursts and beats
  model_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_tail_q - run_head_q < run_ptr_t'(RunDepth) &&
    burst_tail_q - burst_head_q < burst_ptr_t'(BurstDepth))
    else env.fail($sformatf("%0d store runs and %0d bursts in flight, more than the checks hold",
                            run_tail_q - run_head_q, burst_tail_q - burst_head_q));

  aw_of_store_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_new |-> aw_matched)
    else env.fail($sformatf({"AW at 0x%0h with %0d beats is not the next burst of the store runs ",
                             "(%0d waiting, next of slot %0d from line 0x%0h)"},
                            axi_aw_i.addr, int'(axi_aw_i.len) + 1, run_tail_q - run_head_q,
                            run_slot_q[run_at[$clog2(RunDepth)-1:0]],
                            run_first_q[run_at[$clog2(RunDepth)-1:0]]));

  aw_commit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_i && aw_matched |-> allowed(aw_slot))
    else env.fail($sformatf("store of slot %0d sent AW at 0x%0h, but %s",
                            aw_slot, axi_aw_i.addr, why(aw_slot)));

  w_of_burst: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_i |-> w_known && axi_w_i.last == w_last_expected)
    else env.fail($sformatf("W beat (last %0d) does not follow the AW bursts", axi_w_i.last));

  w_commit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_i && w_known |-> allowed(w_slot))
    else env.fail($sformatf("store of slot %0d sent a W beat with strobes 0x%0h, but %s",
                            w_slot, axi_w_i.strb, why(w_slot)));

  // Elements past a fault or a trim, and moves that a flush would take back
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    moved_below_fault: assert property (@(posedge clk_i) disable iff (!rst_ni)
      limited[slot] |-> moved_bytes[slot] <= limit[slot])
      else env.fail($sformatf({"slot %0d moved %0d bytes, more than the %0d below element %0d, ",
                               "where its pre-pass stopped"},
                              slot, moved_bytes[slot], limit[slot], slot_info_i[slot].elem));

    moved_not_flushed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flushed(SLOT_W'(slot)) |-> !moved_q[slot])
      else env.fail($sformatf("slot %0d is flushed after it has moved data", slot));
  end

endmodule

// The whole-design netlist has none of the nets bound here
`ifndef MVU_NETLIST
bind mvu_top tb_commit_checks u_commit_checks (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .slot_info_i     (slot_info),
  .commit_ptr_i    (commit_ptr),
  .flush_i         (flush),
  .lsu_disp_valid_i(unit_disp_valid[UNIT_LSU]),
  .lsu_disp_ready_i(unit_disp_ready[UNIT_LSU]),
  .lsu_disp_i      (unit_disp),
  .txn_valid_i     (txn_valid),
  .txn_ready_i     (txn_ready),
  .txn_i           (txn),
  .load_wr_valid_i (wr_valid[WP_LSD]),
  .load_wr_ready_i (wr_ready[WP_LSD]),
  .load_wr_i       (wr[WP_LSD]),
  .axi_aw_valid_i  (axi_aw_valid_o),
  .axi_aw_ready_i  (axi_aw_ready_i),
  .axi_aw_i        (axi_aw_o),
  .axi_w_valid_i   (axi_w_valid_o),
  .axi_w_ready_i   (axi_w_ready_i),
  .axi_w_i         (axi_w_o)
);
`endif
