// Bounded check of the load side's rings with small depths and a free environment
module fv_load
  import mvu_pkg::*;
#(
    parameter int unsigned RUN_DEPTH   = 4,
    parameter int unsigned ISSUE_DEPTH = 4,
    parameter int unsigned PERM_DEPTH  = 2,
    parameter int unsigned ROB_DEPTH   = 8,
    parameter int unsigned MAX_BEATS   = 4
) (
    input logic                   clk_i,
    input flush_t                 flush_any,
    input logic                   run_valid_any,
    input mem_txn_t               run_any,
    input logic                   move_gate,
    input logic                   cpl_gate,
    input logic                   lw_rq_ready_any,
    input logic                   lw_opnd_gate,
    input logic [MASK_STEP_W-1:0] lw_mask_any,
    input logic                   wr_ready_any,
    input logic                   ar_ready_any,
    input logic                   r_valid_any,
    input axi_r_t                 r_any
);

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned RunPtrW = $clog2(RUN_DEPTH) + 1;
  localparam int unsigned IssuePtrW = $clog2(ISSUE_DEPTH) + 1;
  localparam int unsigned PermPtrW = $clog2(PERM_DEPTH) + 1;

  // Reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic run_ready, move_req, cpl_req, lw_rq_valid, lw_opnd_ready, wr_valid, ar_valid, r_ready;
  logic [SLOT_W-1:0] move_slot, cpl_slot;
  op_req_t lw_rq;
  opnd_t lw_opnd;
  logic lw_opnd_valid;
  wr_req_t wr;
  axi_ar_t ar;
  logic [LSU_INSNS-1:0] ld_valid, ld_busy;
  logic [PADDR_W-1:0] ld_low[LSU_INSNS], ld_high[LSU_INSNS];
  logic [LSU_INSN_W-1:0] entry_zero[AXI_MAX_WRITES];
  logic [LSU_INSN_W-1:0] run_entry_zero[ISSUE_DEPTH];
  logic [PADDR_W-AXI_BOUNDARY_W-1:0] run_page_zero[ISSUE_DEPTH];
  logic [AXI_BOUNDARY_W-6:0] run_line_zero[ISSUE_DEPTH];
  logic [PADDR_W-AXI_BOUNDARY_W-1:0] page_zero[AXI_MAX_WRITES];
  logic [AXI_BOUNDARY_W-6:0] offset_zero[AXI_MAX_WRITES];
  logic err_valid, idle;
  axi_r_t r_beat;

  // Data plays no part in the rings
  always_comb begin
    r_beat = r_any;
    r_beat.data = '0;
  end
  logic [PADDR_W-1:0] err_addr;

  always_comb begin
    for (int index = 0; index < ISSUE_DEPTH; index++) begin
      run_entry_zero[index] = '0;
      run_page_zero[index] = '0;
      run_line_zero[index] = '0;
    end
    for (int index = 0; index < AXI_MAX_WRITES; index++) begin
      entry_zero[index]  = '0;
      page_zero[index]   = '0;
      offset_zero[index] = '0;
    end
  end

  mvu_lsu_load #(
      .ROB_DEPTH  (ROB_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .PERM_DEPTH (PERM_DEPTH),
      .MAX_BEATS  (MAX_BEATS),
      .STORE_RUNS (ISSUE_DEPTH)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .kill_i         (1'b0),
      .flush_i        (flush_any),
      .run_valid_i    (run_valid_any),
      .run_ready_o    (run_ready),
      .run_i          (run_any),
      .st_valid_i     ('0),
      .pend_valid_i   ('0),
      .pend_cross_i   ('0),
      .pend_entry_i   (run_entry_zero),
      .pend_page_i    (run_page_zero),
      .pend_first_i   (run_line_zero),
      .pend_last_i    (run_line_zero),
      .burst_valid_i  ('0),
      .burst_done_i   ('0),
      .burst_entry_i  (entry_zero),
      .burst_page_i   (page_zero),
      .burst_first_i  (offset_zero),
      .burst_last_i   (offset_zero),
      .ld_valid_o     (ld_valid),
      .ld_busy_o      (ld_busy),
      .ld_low_o       (ld_low),
      .ld_high_o      (ld_high),
      .move_req_o     (move_req),
      .move_slot_o    (move_slot),
      .move_grant_i   (move_req && move_gate),
      .cpl_req_o      (cpl_req),
      .cpl_slot_o     (cpl_slot),
      .cpl_grant_i    (cpl_req && cpl_gate),
      .lw_rq_valid_o  (lw_rq_valid),
      .lw_rq_ready_i  (lw_rq_ready_any),
      .lw_rq_o        (lw_rq),
      .lw_opnd_valid_i(lw_opnd_valid),
      .lw_opnd_ready_o(lw_opnd_ready),
      .lw_opnd_i      (lw_opnd),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready_any),
      .wr_o           (wr),
      .axi_ar_valid_o (ar_valid),
      .axi_ar_ready_i (ar_ready_any),
      .axi_ar_o       (ar),
      .axi_r_valid_i  (r_valid_any),
      .axi_r_ready_o  (r_ready),
      .axi_r_i        (r_beat),
      .err_valid_o    (err_valid),
      .err_addr_o     (err_addr),
      .idle_o         (idle)
  );

  // Address unit: a first run opens an instruction and its last run closes
  // it; a flush of the open slot ends it without a last run
  logic open_q;
  logic [SLOT_W-1:0] open_slot_q;
  logic [VREG_W-1:0] open_vreg_q;
  logic [VRF_BYTE_W:0] open_end_q, run_end, vreg_base;
  logic run_take;
  logic held_q;
  mem_txn_t held_run_q;

  assign run_take = run_valid_any && run_ready;
  assign run_end = {1'b0, run_any.vrf_byte} + (VRF_BYTE_W + 1)'(run_any.nbytes);
  assign vreg_base = (VRF_BYTE_W + 1)'({run_any.vreg, 6'b0});

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_slot_q <= '0;
      open_vreg_q <= '0;
      open_end_q <= '0;
      held_q <= 1'b0;
      held_run_q <= '0;
    end else begin
      held_q <= run_valid_any && !run_ready;
      held_run_q <= run_any;
      if (run_take) begin
        open_q <= !run_any.last;
        open_slot_q <= run_any.slot;
        open_vreg_q <= run_any.vreg;
        open_end_q <= run_end;
      end
      if (flush_any.valid && flush_any.slots[open_slot_q] &&
          !(run_take && run_any.first && run_any.slot != open_slot_q)) begin
        open_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && run_valid_any) begin
      assume (!run_any.store);
      assume (!run_any.seg);
      assume (run_any.first == !open_q);
      assume (run_any.first || run_any.slot == open_slot_q);
      assume (!(flush_any.valid && flush_any.slots[run_any.slot]));
      assume (run_any.nbytes <= TXN_BYTES_W'(64));
      assume ({1'b0, run_any.vrf_byte} + (VRF_BYTE_W + 1)'(run_any.nbytes) <=
              (VRF_BYTE_W + 1)'(NUM_GROUPS * GROUP_BYTES));
      assume (run_any.addr[PADDR_W-1:13] == '0);
      // Runs of one load go up its register group without overlap (one field)
      assume ({1'b0, run_any.vrf_byte} >= vreg_base);
      assume (run_end <= vreg_base + (VRF_BYTE_W + 1)'(512));
      assume (run_any.first || run_any.vreg == open_vreg_q);
      assume (run_any.first || {1'b0, run_any.vrf_byte} >= open_end_q);
      // A slot is not reused while a live load still holds it
      for (int index = 0; index < LSU_INSNS; index++) begin
        if (run_any.first && u_load.lq_valid_q[index] && !u_load.lq_dead_q[index]) begin
          assume (u_load.lq_slot_q[index] != run_any.slot);
        end
      end
    end
    if (rst_n && held_q && !(flush_any.valid && flush_any.slots[held_run_q.slot])) begin
      assume (run_valid_any && run_any == held_run_q);
    end
  end

  // Register file: permissions come back in request order, three at most held
  localparam int unsigned PermHeld = 3;
  logic [CTX_W-1:0] perm_ctx_q[PermHeld];
  logic [SLOT_W-1:0] perm_slot_q[PermHeld];
  logic [1:0] perm_count_q;
  logic perm_push, perm_pop;

  assign perm_push = lw_rq_valid && lw_rq_ready_any;
  assign perm_pop = lw_opnd_valid && lw_opnd_ready;
  assign lw_opnd_valid = perm_count_q != '0 && lw_opnd_gate;

  always_comb begin
    lw_opnd = '0;
    lw_opnd.slot = perm_slot_q[0];
    lw_opnd.ctx = perm_ctx_q[0];
    lw_opnd.mask = lw_mask_any;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      perm_count_q <= '0;
      for (int index = 0; index < PermHeld; index++) begin
        perm_ctx_q[index]  <= '0;
        perm_slot_q[index] <= '0;
      end
    end else begin
      if (perm_pop) begin
        for (int index = 0; index < PermHeld - 1; index++) begin
          perm_ctx_q[index]  <= perm_ctx_q[index+1];
          perm_slot_q[index] <= perm_slot_q[index+1];
        end
      end
      if (perm_push) begin
        perm_ctx_q[2'(perm_count_q - 2'(perm_pop))]  <= lw_rq.ctx;
        perm_slot_q[2'(perm_count_q - 2'(perm_pop))] <= lw_rq.slot;
      end
      perm_count_q <= perm_count_q + 2'(perm_push) - 2'(perm_pop);
    end
  end

  always_comb begin
    if (rst_n && lw_rq_ready_any) assume (perm_count_q < 2'(PermHeld));
  end

  // Memory: beats only for open bursts, last on the burst's final beat
  logic [AXI_LEN_W:0] beats_left_q[NumIds];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int index = 0; index < NumIds; index++) beats_left_q[index] <= '0;
    end else begin
      for (int index = 0; index < NumIds; index++) begin
        if (ar_valid && ar_ready_any && ar.id == AXI_ID_W'(index)) begin
          beats_left_q[index] <= (AXI_LEN_W + 1)'(ar.len) + 1'b1;
        end else if (r_valid_any && r_ready && r_any.id == AXI_ID_W'(index)) begin
          beats_left_q[index] <= beats_left_q[index] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && r_valid_any) begin
      assume (beats_left_q[r_any.id] != '0);
      assume (r_any.last == (beats_left_q[r_any.id] == (AXI_LEN_W + 1)'(1)));
      assume (!(ar_valid && ar_ready_any && ar.id == r_any.id));
    end
  end

  // Ring and queue invariants
  logic [RunPtrW-1:0] run_count, drain_offset;

  assign run_count = u_load.run_tail_q - u_load.run_head_q;
  assign drain_offset = u_load.u_merge.run_drain_q - u_load.run_head_q;

  always_comb begin
    if (rst_n) begin
      assert (run_count <= RunPtrW'(RUN_DEPTH));
      assert (drain_offset <= run_count);
      assert (u_load.issue_ar == u_load.issue_tail_q ||
              RunPtrW'(u_load.ar_ring_offset) < run_count);
      assert (IssuePtrW'(u_load.issue_ar - u_load.issue_head_q) <=
              IssuePtrW'(u_load.issue_tail_q - u_load.issue_head_q));
      assert (PermPtrW'(u_load.perm_tail_q - u_load.perm_head_q) <= PermPtrW'(PERM_DEPTH));
      // Every write goes out under the permission of its own group and load
      assert (!(u_load.write_go && u_load.group_write) ||
              lw_opnd.ctx[GROUP_IDX_W-1:0] == u_load.group_index);
      assert (!(u_load.write_go && u_load.group_write) ||
              lw_opnd.ctx[CTX_W-1-:LSU_TAG_W] == u_load.group_tag);
      // A permission request names a load still in the table
      assert (!u_load.perm_issue || u_load.lq_valid_q[u_load.perm_item.entry]);
      // A load has moved at its first read burst, before any group write
      assert (!(u_load.write_go && u_load.group_write) ||
              u_load.lq_moved_q[u_load.group_entry]);
    end
  end

  // The run ring wraps: a fifth run enters while an older one is still held
  logic [3:0] pushes_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) pushes_q <= '0;
    else if (run_take && pushes_q != 4'hf) pushes_q <= pushes_q + 1'b1;
  end

  always_comb begin
    if (rst_n) cover (pushes_q == 4'd5 && run_count != '0);
    if (rst_n) cover (pushes_q == 4'd6 && u_load.perm_tail_q != u_load.perm_head_q);
  end

endmodule
