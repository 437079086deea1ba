// Proof harness of the load side: permissions in order, memory zero but for one watched byte
module lsu_load_top
  import mvu_pkg::*;
#(
    parameter int unsigned RUN_DEPTH    = 4,
    parameter int unsigned ISSUE_DEPTH  = 2,
    parameter int unsigned PERM_DEPTH   = 2,
    parameter int unsigned ROB_DEPTH    = 8,
    parameter int unsigned MAX_BEATS    = 4,
    parameter bit          SEGMENT_ONLY = 1'b0,
    parameter int unsigned RUN_BYTES    = 64
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input flush_t                     flush,
    input logic                       run_valid,
    input mem_txn_t                   run,
    input logic                       move_gate,
    input logic                       cpl_gate,
    input logic                       lw_rq_ready,
    input logic                       lw_opnd_gate,
    input logic     [MASK_STEP_W-1:0] lw_mask,
    input logic                       wr_ready,
    input logic                       ar_ready,
    input logic                       r_valid,
    input logic     [   AXI_ID_W-1:0] r_id,
    input logic     [            1:0] r_resp,
    input logic                       watch_pick,
    input logic     [ VRF_BYTE_W-1:0] watch_byte,
    input logic     [    PADDR_W-1:0] watch_addr,
    input logic     [            7:0] watch_data,
    input logic     [ ELEM_IDX_W-1:0] watch_elem,
    input logic                       watch_active
);

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned LineW = PADDR_W - 5;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) start_in_reset : assume (!rst_ni);
  end

  logic run_ready, move_req, cpl_req, lw_rq_valid, lw_opnd_ready, wr_valid, ar_valid, r_ready;
  logic [SLOT_W-1:0] move_slot, cpl_slot;
  op_req_t lw_rq;
  opnd_t lw_opnd;
  logic lw_opnd_valid;
  wr_req_t wr;
  axi_ar_t ar;
  axi_r_t r_beat;
  logic [LSU_INSNS-1:0] ld_valid, ld_busy;
  logic [PADDR_W-1:0] ld_low[LSU_INSNS], ld_high[LSU_INSNS];
  logic [LSU_INSN_W-1:0] entry_none[AXI_MAX_WRITES];
  logic [LSU_INSN_W-1:0] run_entry_none[ISSUE_DEPTH];
  logic [PADDR_W-AXI_BOUNDARY_W-1:0] run_page_none[ISSUE_DEPTH];
  logic [AXI_BOUNDARY_W-6:0] run_line_none[ISSUE_DEPTH];
  logic [PADDR_W-AXI_BOUNDARY_W-1:0] page_none[AXI_MAX_WRITES];
  logic [AXI_BOUNDARY_W-6:0] offset_none[AXI_MAX_WRITES];
  logic err_valid, idle;
  logic [PADDR_W-1:0] err_addr;
  logic move_grant, cpl_grant;

  always_comb begin
    for (int index = 0; index < ISSUE_DEPTH; index++) begin
      run_entry_none[index] = '0;
      run_page_none[index]  = '0;
      run_line_none[index]  = '0;
    end
    for (int index = 0; index < AXI_MAX_WRITES; index++) begin
      entry_none[index]  = '0;
      page_none[index]   = '0;
      offset_none[index] = '0;
    end
  end

  assign move_grant = move_req && move_gate && !flush.valid;
  assign cpl_grant  = cpl_req && cpl_gate;

  mvu_lsu_load #(
      .ROB_DEPTH  (ROB_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .PERM_DEPTH (PERM_DEPTH),
      .MAX_BEATS  (MAX_BEATS),
      .STORE_RUNS (ISSUE_DEPTH)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (flush.valid),
      .flush_i        (flush),
      .run_valid_i    (run_valid),
      .run_ready_o    (run_ready),
      .run_i          (run),
      .st_valid_i     ('0),
      .pend_valid_i   ('0),
      .pend_cross_i   ('0),
      .pend_entry_i   (run_entry_none),
      .pend_page_i    (run_page_none),
      .pend_first_i   (run_line_none),
      .pend_last_i    (run_line_none),
      .burst_valid_i  ('0),
      .burst_done_i   ('0),
      .burst_entry_i  (entry_none),
      .burst_page_i   (page_none),
      .burst_first_i  (offset_none),
      .burst_last_i   (offset_none),
      .ld_valid_o     (ld_valid),
      .ld_busy_o      (ld_busy),
      .ld_low_o       (ld_low),
      .ld_high_o      (ld_high),
      .move_req_o     (move_req),
      .move_slot_o    (move_slot),
      .move_grant_i   (move_grant),
      .cpl_req_o      (cpl_req),
      .cpl_slot_o     (cpl_slot),
      .cpl_grant_i    (cpl_grant),
      .lw_rq_valid_o  (lw_rq_valid),
      .lw_rq_ready_i  (lw_rq_ready),
      .lw_rq_o        (lw_rq),
      .lw_opnd_valid_i(lw_opnd_valid),
      .lw_opnd_ready_o(lw_opnd_ready),
      .lw_opnd_i      (lw_opnd),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_o           (wr),
      .axi_ar_valid_o (ar_valid),
      .axi_ar_ready_i (ar_ready),
      .axi_ar_o       (ar),
      .axi_r_valid_i  (r_valid),
      .axi_r_ready_o  (r_ready),
      .axi_r_i        (r_beat),
      .err_valid_o    (err_valid),
      .err_addr_o     (err_addr),
      .idle_o         (idle)
  );

  mvu_lsu_load_check #(
      .WITNESS_YOUNGER(!SEGMENT_ONLY)
  ) u_load_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .run_valid_i   (run_valid),
      .run_ready_o   (run_ready),
      .run_i         (run),
      .move_req_o    (move_req),
      .move_slot_o   (move_slot),
      .move_grant_i  (move_grant),
      .cpl_req_o     (cpl_req),
      .cpl_slot_o    (cpl_slot),
      .cpl_grant_i   (cpl_grant),
      .wr_valid_o    (wr_valid),
      .wr_ready_i    (wr_ready),
      .wr_o          (wr),
      .axi_ar_valid_o(ar_valid),
      .axi_ar_ready_i(ar_ready),
      .axi_ar_o      (ar),
      .axi_r_valid_i (r_valid),
      .axi_r_ready_o (r_ready),
      .axi_r_i       (r_beat),
      .err_valid_o   (err_valid),
      .err_addr_o    (err_addr),
      .watch_pick_i  (watch_pick),
      .watch_byte_i  (watch_byte),
      .watch_addr_i  (watch_addr),
      .watch_data_i  (watch_data),
      .watch_elem_i  (watch_elem),
      .watch_active_i(watch_active)
  );

  // Watched byte fixed for the whole trace
  logic [VRF_BYTE_W-1:0] watch_byte_q;
  logic [PADDR_W-1:0] watch_addr_q;
  logic [7:0] watch_data_q;
  logic [ELEM_IDX_W-1:0] watch_elem_q;
  logic watch_active_q;
  logic watch_same;

  always_ff @(posedge clk_i) begin
    watch_byte_q   <= watch_byte;
    watch_addr_q   <= watch_addr;
    watch_data_q   <= watch_data;
    watch_elem_q   <= watch_elem;
    watch_active_q <= watch_active;
  end

  assign watch_same = watch_byte == watch_byte_q && watch_addr == watch_addr_q &&
      watch_data == watch_data_q && watch_elem == watch_elem_q && watch_active == watch_active_q;

  always_comb begin
    if (started_q) begin
      watch_fixed : assume (watch_same);
    end
    watch_nonzero : assume (watch_data != '0);
  end

  // Runs are held until taken unless their load is flushed, and stay small,
  // in an 8 KiB space and inside the register group they name. The checker
  // keeps segment runs inside the groups of their fields. A segment load
  // writes its first group three cycles after a plain one, so a deeper task
  // takes segment runs alone.
  logic held_q;
  mem_txn_t held_run_q;
  logic [VRF_BYTE_W:0] run_end, vreg_base;
  logic run_fits;

  assign run_end = {1'b0, run.vrf_byte} + (VRF_BYTE_W + 1)'(run.nbytes);
  assign vreg_base = (VRF_BYTE_W + 1)'({run.vreg, 6'b0});
  assign run_fits = !run.store && (run.seg || !SEGMENT_ONLY) &&
      run.nbytes <= TXN_BYTES_W'(RUN_BYTES) && run.addr[PADDR_W-1:13] == '0 &&
      run.addr[12:0] + 14'(run.nbytes) <= 14'(1 << 13) &&
      (run.seg || ({1'b0, run.vrf_byte} >= vreg_base &&
                   run_end <= vreg_base + (VRF_BYTE_W + 1)'(512) &&
                   run_end <= (VRF_BYTE_W + 1)'(NUM_GROUPS * GROUP_BYTES)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= run_valid && !run_ready;
    end
  end

  always_ff @(posedge clk_i) held_run_q <= run;

  always_comb begin
    if (rst_ni && run_valid) begin
      run_shape : assume (run_fits);
      run_not_flushed : assume (!(flush.valid && flush.slots[run.slot]));
    end
    if (rst_ni && held_q && !(flush.valid && flush.slots[held_run_q.slot])) begin
      run_held : assume (run_valid && run == held_run_q);
    end
  end

  // Register file: permissions come back in request order, three at most held.
  // Mask bits are free but for the watched element's.
  localparam int unsigned PermHeld = 3;
  logic [CTX_W-1:0] perm_ctx_q[PermHeld];
  logic [SLOT_W-1:0] perm_slot_q[PermHeld];
  logic [ELEM_IDX_W-1:0] perm_base_q[PermHeld];
  logic [ELEM_IDX_W-1:0] watch_step;
  logic [1:0] perm_count_q;
  logic perm_push, perm_pop;

  assign perm_push = lw_rq_valid && lw_rq_ready;
  assign perm_pop = lw_opnd_valid && lw_opnd_ready;
  assign lw_opnd_valid = perm_count_q != '0 && lw_opnd_gate;

  assign watch_step = watch_elem - perm_base_q[0];

  always_comb begin
    lw_opnd = '0;
    lw_opnd.slot = perm_slot_q[0];
    lw_opnd.ctx = perm_ctx_q[0];
    lw_opnd.mask = lw_mask;
    if (watch_elem >= perm_base_q[0] && watch_step < ELEM_IDX_W'(MASK_STEP_W)) begin
      lw_opnd.mask[watch_step[$clog2(MASK_STEP_W)-1:0]] = watch_active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_count_q <= '0;
      for (int index = 0; index < PermHeld; index++) begin
        perm_ctx_q[index]  <= '0;
        perm_slot_q[index] <= '0;
        perm_base_q[index] <= '0;
      end
    end else begin
      if (perm_pop) begin
        for (int index = 0; index < PermHeld - 1; index++) begin
          perm_ctx_q[index]  <= perm_ctx_q[index+1];
          perm_slot_q[index] <= perm_slot_q[index+1];
          perm_base_q[index] <= perm_base_q[index+1];
        end
      end
      if (perm_push) begin
        perm_ctx_q[2'(perm_count_q-2'(perm_pop))]  <= lw_rq.ctx;
        perm_slot_q[2'(perm_count_q-2'(perm_pop))] <= lw_rq.slot;
        perm_base_q[2'(perm_count_q-2'(perm_pop))] <= lw_rq.mask_base;
      end
      perm_count_q <= perm_count_q + 2'(perm_push) - 2'(perm_pop);
    end
  end

  always_comb begin
    if (rst_ni && lw_rq_ready) begin
      perm_room : assume (perm_count_q < 2'(PermHeld) && !(flush.valid && flush.slots[lw_rq.slot]));
    end
  end

  // Memory: beats only of bursts sent, in burst order per id, last on the
  // final beat, with any response. Every byte reads zero except the watched one.
  logic [AXI_LEN_W:0] beats_left_q[NumIds];
  logic [LineW-1:0] line_q[NumIds];
  logic beat_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        beats_left_q[id] <= '0;
        line_q[id] <= '0;
      end
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (ar_valid && ar_ready && ar.id == AXI_ID_W'(id)) begin
          beats_left_q[id] <= (AXI_LEN_W + 1)'(ar.len) + 1'b1;
          line_q[id] <= ar.addr[PADDR_W-1:5];
        end else if (r_valid && r_ready && r_id == AXI_ID_W'(id)) begin
          beats_left_q[id] <= beats_left_q[id] - 1'b1;
          line_q[id] <= line_q[id] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    r_beat = '0;
    r_beat.id = r_id;
    r_beat.resp = r_resp;
    r_beat.last = beats_left_q[r_id] == (AXI_LEN_W + 1)'(1);
    if (line_q[r_id] == watch_addr[PADDR_W-1:5]) r_beat.data[8*watch_addr[4:0]+:8] = watch_data;
  end

  assign beat_expected = beats_left_q[r_id] != '0 && !(ar_valid && ar_ready && ar.id == r_id);

  always_comb begin
    if (rst_ni && r_valid) begin
      beat_of_burst : assume (beat_expected);
    end
  end

endmodule
