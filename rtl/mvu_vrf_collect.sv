// Operand collection for one requester. An accepted request bids for its
// banks once its queue has room and waits in the collector for the reads it
// lost. Every read lands, spread, in the queue entry being assembled, and the
// beat is pushed the cycle after the last read with its mask window from the
// v0 shadow. Only the operands, spreading and mask of the requester's row are
// built. Room counts this cycle's pop, so two entries keep one beat per cycle
// flowing while rq_ready stays registered. The unit's operand ready arrives
// late, so the bids assume that the head beat leaves, and a grant that finds
// no room after all is dropped and its reads asked for again. While the unit
// holds its beat, such bids yield to every other requester.
`include "mvu_assert.svh"

module mvu_vrf_collect
  import mvu_pkg::*;
#(
  localparam int unsigned NumOpnds = 3,
  parameter int unsigned QUEUE_DEPTH = 2,
  // Row of the requester table, operands in the order c, b, a. The defaults
  // are sized, because Verilator 5.052 takes an override of 1 for a default
  // of '1.
  parameter logic [NumOpnds-1:0] READS = {NumOpnds{1'b1}},
  parameter logic [NumOpnds-1:0][1:0] MAX_RATIO = {NumOpnds{2'd3}},
  parameter bit MASK = 1'b1,
  localparam int unsigned NumRead = 32'(READS[0]) + 32'(READS[1]) + 32'(READS[2]),
  // Operands leave packed, read operands only, because constant fields on a
  // module boundary cost a buffer per bit in hierarchical synthesis
  localparam int unsigned DataW = (NumRead > 0) ? NumRead * GROUP_W : 1
) (
  input logic   clk_i,
  input logic   rst_ni,
  input flush_t flush_i,

  // Approved requests
  input  logic    rq_valid_i,
  output logic    rq_ready_o,
  input  op_req_t rq_i,

  // Operand arbiter
  output logic [     SLOT_W-1:0] head_slot_o,
  output logic [   NumOpnds-1:0] need_o,
  output logic                   room_o,
  output logic                   yield_o,
  output logic [GROUP_IDX_W-1:0] need_group_o[NumOpnds],
  input  logic [   NumOpnds-1:0] grant_i,

  // Bank read data and v0. A row without operands leaves the bank data unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [GROUP_W-1:0] bank_data_i[NUM_BANKS],
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [   VLEN-1:0] v0_i,

  // Operand queue and releases
  output logic                       opnd_valid_o,
  input  logic                       opnd_ready_i,
  output logic     [     SLOT_W-1:0] opnd_slot_o,
  output logic     [      CTX_W-1:0] opnd_ctx_o,
  output logic     [      DataW-1:0] opnd_data_o,
  output logic     [MASK_STEP_W-1:0] opnd_mask_o,
  output rd_done_t                   rd_done_o
);

  localparam int unsigned GroupShift = $clog2(GROUP_W);
  localparam int unsigned NumMaskWords = VLEN / MASK_STEP_W;
  localparam int unsigned MaskWordShift = $clog2(MASK_STEP_W);
  localparam int unsigned NumNibbles = MASK_STEP_W / 4;

  function automatic logic slot_flushed(input logic [SLOT_W-1:0] slot);
    return flush_i.valid && flush_i.slots[slot];
  endfunction

  // Collector
  logic coll_valid_d, coll_valid_q;
  op_req_t coll_req_q;
  logic [NumOpnds-1:0] coll_pending_d, coll_pending_q;

  // Beat stage
  logic beat_valid_d, beat_valid_q;
  // The destination fields are the sequencer's, so they pass unused
  /* verilator lint_off UNUSEDSIGNAL */
  op_req_t beat_req_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic rq_ready_d, rq_ready_q;
  logic                        stall_q;
  logic                        room_hold;
  logic                        room_pop;
  logic      [   NumOpnds-1:0] taken;
  logic                        accept;
  op_req_t                     head;
  opnd_sel_t                   head_sel       [NumOpnds];
  logic                        head_live;
  logic                        room;
  logic      [   NumOpnds-1:0] pending;
  logic      [   NumOpnds-1:0] remaining;
  logic                        head_done;

  logic                        push;
  // Only spread operands look at the collector's selectors
  /* verilator lint_off UNUSEDSIGNAL */
  opnd_sel_t                   coll_sel       [NumOpnds];
  /* verilator lint_on UNUSEDSIGNAL */
  opnd_sel_t                   beat_sel       [NumOpnds];
  logic      [   NumOpnds-1:0] fill;
  // Rows without operands leave the fill data unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    GROUP_W-1:0] fill_data      [NumOpnds];
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      DataW-1:0] fill_packed;
  logic      [   NumOpnds-1:0] present;
  logic      [MASK_STEP_W-1:0] beat_mask;
  logic      [ NUM_GROUPS-1:0] release_groups;

  // Head of the requester
  assign accept = rq_valid_i && rq_ready_q;
  assign head = coll_valid_q ? coll_req_q : rq_i;
  assign head_sel = '{head.a, head.b, head.c};
  assign head_live = coll_valid_q ? !slot_flushed(
      coll_req_q.slot
  ) : (accept && !slot_flushed(
      rq_i.slot
  ));

  always_comb begin
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      pending[opnd] = READS[opnd] && (coll_valid_q ? coll_pending_q[opnd] :
          (head_sel[opnd].valid && head_sel[opnd].read));
      need_group_o[opnd] = head_sel[opnd].group;
    end
  end

  // A request starts once the entry it will fill is free after this cycle.
  // Its later reads land in the same entry, which stays free. Bids count on
  // the head beat leaving, and grants are kept only with room.
  assign head_slot_o = head.slot;
  assign need_o = head_live ? pending : '0;
  assign room_o = room_pop;
  assign yield_o = stall_q && !room_hold;
  assign taken = room ? grant_i : '0;
  assign remaining = pending & ~taken;
  assign head_done = head_live && room && remaining == '0;

  // Next state
  assign coll_valid_d = head_live && !head_done;
  assign coll_pending_d = remaining;
  assign beat_valid_d = head_done;
  assign rq_ready_d = !coll_valid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coll_valid_q <= 1'b0;
      coll_pending_q <= '0;
      beat_valid_q <= 1'b0;
      rq_ready_q <= 1'b0;
      stall_q <= 1'b0;
    end else begin
      coll_valid_q <= coll_valid_d;
      coll_pending_q <= coll_pending_d;
      beat_valid_q <= beat_valid_d;
      rq_ready_q <= rq_ready_d;
      stall_q <= opnd_valid_o && !opnd_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      coll_req_q <= rq_i;
    end
    if (head_done) begin
      beat_req_q <= head;
    end
  end

  assign rq_ready_o = rq_ready_q;
  assign coll_sel   = '{coll_req_q.a, coll_req_q.b, coll_req_q.c};
  assign beat_sel   = '{beat_req_q.a, beat_req_q.b, beat_req_q.c};

  // Operands of the row. A read is spread and written into the tail entry of
  // the queue in the cycle after its grant, so the entry holds the operands
  // of a request that takes several cycles to collect. Reuse operands are
  // written at the push.
  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
    if (READS[opnd]) begin : g_read
      logic                 capture_valid_q;
      logic [NUM_BANKS-1:0] capture_bank_q;
      logic [  GROUP_W-1:0] bank_raw;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          capture_valid_q <= 1'b0;
        end else begin
          capture_valid_q <= taken[opnd];
        end
      end

      // One-hot bank of the read
      always_ff @(posedge clk_i) begin
        if (taken[opnd]) begin
          capture_bank_q <= NUM_BANKS'(1) << bank_of(head_sel[opnd].group);
        end
      end

      always_comb begin
        bank_raw = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          bank_raw |= capture_bank_q[bank] ? bank_data_i[bank] : '0;
        end
      end

      if (MAX_RATIO[opnd] != 2'd0) begin : g_spread
        // Only the spreading fields of the selector are used
        /* verilator lint_off UNUSEDSIGNAL */
        opnd_sel_t               fill_sel;
        /* verilator lint_on UNUSEDSIGNAL */
        logic      [GROUP_W-1:0] reuse_q;
        logic      [GROUP_W-1:0] raw;

        // A capture belongs to the request in the beat stage when there is
        // one, and to the request in the collector otherwise
        assign fill_sel = beat_valid_q ? beat_sel[opnd] : coll_sel[opnd];
        assign raw = capture_valid_q ? bank_raw : reuse_q;
        assign fill[opnd] = capture_valid_q ||
            (beat_valid_q && beat_sel[opnd].valid && !beat_sel[opnd].read);

        always_ff @(posedge clk_i) begin
          if (capture_valid_q) begin
            reuse_q <= bank_raw;
          end
        end

        mvu_vrf_spread #(
          .MAX_RATIO(int'(MAX_RATIO[opnd]))
        ) u_spread (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (fill[opnd]),
          .eew_i   (fill_sel.eew),
          .ratio_i (fill_sel.ratio),
          .part_i  (fill_sel.part),
          .sext_i  (fill_sel.sext),
          .group_i (raw),
          .spread_o(fill_data[opnd])
        );
      end else begin : g_plain
        assign fill[opnd] = capture_valid_q;
        assign fill_data[opnd] = bank_raw;
      end

      assign present[opnd] = beat_sel[opnd].valid;

      `MVU_ASSERT(CaptureOnlyRead, beat_valid_q && capture_valid_q |-> beat_sel[opnd].read, clk_i,
                  rst_ni)
    end else begin : g_absent
      assign fill[opnd] = 1'b0;
      assign fill_data[opnd] = '0;
      assign present[opnd] = 1'b0;
    end
  end

  // Mask window from v0. The base is a multiple of four, and the window runs
  // to the end of the 32-element block holding it, with zeros after that. The
  // block and the nibble are picked one-hot, decoded when the beat stage is
  // loaded.
  if (MASK) begin : g_mask
    logic [NumMaskWords-1:0] word_q;
    logic [  NumNibbles-1:0] nibble_q;
    logic [ MASK_STEP_W-1:0] word;

    always_ff @(posedge clk_i) begin
      if (head_done) begin
        word_q <= head.mask_valid ?
            NumMaskWords'(1) << head.mask_base[ELEM_IDX_W-1:MaskWordShift] : '0;
        nibble_q <= NumNibbles'(1) << head.mask_base[MaskWordShift-1:2];
      end
    end

    always_comb begin
      word = '0;
      for (int index = 0; index < NumMaskWords; index++) begin
        word |= word_q[index] ? v0_i[index*MASK_STEP_W+:MASK_STEP_W] : '0;
      end
      beat_mask = '0;
      for (int nibble = 0; nibble < NumNibbles; nibble++) begin
        beat_mask |= nibble_q[nibble] ? word >> (4 * nibble) : '0;
      end
    end
  end else begin : g_no_mask
    assign beat_mask = '0;
  end

  assign push = beat_valid_q && !slot_flushed(beat_req_q.slot);

  // Releases of last reads
  always_comb begin
    release_groups = '0;
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      if (READS[opnd] && beat_sel[opnd].valid && beat_sel[opnd].last) begin
        release_groups[beat_sel[opnd].group] = 1'b1;
      end
    end
    if (MASK && beat_req_q.mask_valid && beat_req_q.mask_last) begin
      release_groups[GROUP_IDX_W'(beat_req_q.mask_base>>GroupShift)] = 1'b1;
    end
  end

  assign rd_done_o.valid = push && release_groups != '0;
  assign rd_done_o.slot = beat_req_q.slot;
  assign rd_done_o.release_groups = release_groups;

  // Read operands packed in the order a, b, c
  if (NumRead == 0) begin : g_no_data
    assign fill_packed = '0;
  end

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_pack
    if (READS[opnd]) begin : g_read
      localparam int unsigned Offset = (opnd > 0 ? 32'(READS[0]) : 0) +
          (opnd > 1 ? 32'(READS[1]) : 0);
      assign fill_packed[Offset*GROUP_W+:GROUP_W] = fill_data[opnd];
    end
  end

  mvu_vrf_opq #(
    .DEPTH(QUEUE_DEPTH),
    .READS(READS),
    .MASK (MASK)
  ) u_opq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (flush_i),
    .fill_i        (fill),
    .fill_data_i   (fill_packed),
    .push_present_i(present),
    .push_mask_i   (beat_mask),
    .push_i        (push),
    .push_slot_i   (beat_req_q.slot),
    .push_ctx_i    (beat_req_q.ctx),
    .pop_valid_o   (opnd_valid_o),
    .pop_ready_i   (opnd_ready_i),
    .pop_slot_o    (opnd_slot_o),
    .pop_ctx_o     (opnd_ctx_o),
    .pop_data_o    (opnd_data_o),
    .pop_mask_o    (opnd_mask_o),
    .room_o        (room),
    .room_hold_o   (room_hold),
    .room_pop_o    (room_pop)
  );

  // Requests stay inside the row
  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_row_check
    localparam logic [3:0] LegalRatios = ~(4'b1110 << MAX_RATIO[opnd]);

    // Only the use fields of the selector are checked against the row
    /* verilator lint_off UNUSEDSIGNAL */
    opnd_sel_t sel;
    /* verilator lint_on UNUSEDSIGNAL */
    assign sel = (opnd == 0) ? rq_i.a : (opnd == 1) ? rq_i.b : rq_i.c;

    // Each check is built only where the row can fail it, so no property
    // has a constant consequent
    if (!READS[opnd]) begin : g_absent
      `MVU_ASSERT(OperandInRow, !(accept && sel.valid), clk_i, rst_ni)
    end else begin : g_present
      `MVU_ASSERT(RatioInRow, accept && sel.valid |-> LegalRatios[sel.ratio], clk_i, rst_ni)
      if (MAX_RATIO[opnd] == 2'd0) begin : g_plain
        `MVU_ASSERT(ReuseOnlySpread, !(accept && sel.valid && !sel.read), clk_i, rst_ni)
      end
    end
  end

  `MVU_ASSERT(MaskInRow, accept |-> !rq_i.mask_valid || MASK, clk_i, rst_ni)
  `MVU_ASSERT(MaskBaseAligned, accept && rq_i.mask_valid |-> rq_i.mask_base[1:0] == 2'b00, clk_i,
              rst_ni)
  `MVU_ASSERT(AcceptOnlyWhenCollectorEmpty, accept |-> !coll_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(GrantOnlyWithRoom, grant_i != '0 |-> room_pop, clk_i, rst_ni)
  `MVU_ASSERT(YieldOnlyAfterStall, yield_o |-> stall_q, clk_i, rst_ni)
  `MVU_COVER(GrantDropped, grant_i != '0 && !room, clk_i, rst_ni)
  // The sequencer withdraws a waiting request in the cycle its slot is flushed
  `MVU_ASSERT(RequestStable, rq_valid_i && !rq_ready_o && !slot_flushed(rq_i.slot
                             ) |=> rq_valid_i && $stable(rq_i) || slot_flushed($past(rq_i.slot)),
              clk_i, rst_ni)

endmodule
