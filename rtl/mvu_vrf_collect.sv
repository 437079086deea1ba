// Operand collection for one requester. An accepted request bids for its
// banks in the cycle it arrives, waits in the collector for the reads it
// lost, and its beat is formed the cycle after its last read: bank data or
// the operand's reuse register, spread, plus the mask window from the v0
// shadow. rq_ready is registered and counts the collector, the beat stage and
// the queue, so an accepted request always finds room in the queue.
`include "mvu_assert.svh"

module mvu_vrf_collect
  import mvu_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 3,
  localparam int unsigned NumOpnds = 3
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
  output logic [GROUP_IDX_W-1:0] need_group_o[NumOpnds],
  input  logic [   NumOpnds-1:0] grant_i,

  // Bank read data and v0
  input logic [GROUP_W-1:0] bank_data_i[NUM_BANKS],
  input logic [   VLEN-1:0] v0_i,

  // Operand queue and releases
  output logic     opnd_valid_o,
  input  logic     opnd_ready_i,
  output opnd_t    opnd_o,
  output rd_done_t rd_done_o
);

  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned GroupShift = $clog2(GROUP_W);

  function automatic logic slot_flushed(input logic [SLOT_W-1:0] slot);
    return flush_i.valid && flush_i.slots[slot];
  endfunction

  // Collector
  logic coll_valid_d, coll_valid_q;
  op_req_t coll_req_q;
  logic [NumOpnds-1:0] coll_pending_d, coll_pending_q;

  // Beat stage and read captures
  logic beat_valid_d, beat_valid_q;
  // The destination fields are the sequencer's, so they pass unused
  /* verilator lint_off UNUSEDSIGNAL */
  op_req_t                  beat_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  NumOpnds-1:0] capture_valid_q;
  logic    [BANK_IDX_W-1:0] capture_bank_q  [NumOpnds];
  logic    [   GROUP_W-1:0] reuse_q         [NumOpnds];

  logic rq_ready_d, rq_ready_q;
  logic                       accept;
  op_req_t                    head;
  opnd_sel_t                  head_sel         [NumOpnds];
  logic                       head_live;
  logic      [  NumOpnds-1:0] pending;
  logic      [  NumOpnds-1:0] remaining;
  logic                       head_done;

  logic                       push;
  opnd_t                      beat;
  opnd_sel_t                  beat_sel         [NumOpnds];
  logic      [   GROUP_W-1:0] raw              [NumOpnds];
  logic      [   GROUP_W-1:0] spread           [NumOpnds];
  logic      [NUM_GROUPS-1:0] release_groups;
  logic      [    CountW-1:0] queue_count_next;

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
      pending[opnd] = coll_valid_q ? coll_pending_q[opnd] :
          (head_sel[opnd].valid && head_sel[opnd].read);
      need_group_o[opnd] = head_sel[opnd].group;
    end
  end

  assign head_slot_o = head.slot;
  assign need_o = head_live ? pending : '0;
  assign remaining = need_o & ~grant_i;
  assign head_done = head_live && remaining == '0;

  // Next state
  assign coll_valid_d = head_live && remaining != '0;
  assign coll_pending_d = remaining;
  assign beat_valid_d = head_done;
  assign rq_ready_d = !coll_valid_d && (32'(queue_count_next) + 32'(beat_valid_d) < QUEUE_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coll_valid_q <= 1'b0;
      coll_pending_q <= '0;
      beat_valid_q <= 1'b0;
      capture_valid_q <= '0;
      rq_ready_q <= 1'b0;
    end else begin
      coll_valid_q <= coll_valid_d;
      coll_pending_q <= coll_pending_d;
      beat_valid_q <= beat_valid_d;
      capture_valid_q <= grant_i;
      rq_ready_q <= rq_ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      coll_req_q <= rq_i;
    end
    if (head_done) begin
      beat_req_q <= head;
    end
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      if (grant_i[opnd]) begin
        capture_bank_q[opnd] <= bank_of(head_sel[opnd].group);
      end
      if (capture_valid_q[opnd]) begin
        reuse_q[opnd] <= raw[opnd];
      end
    end
  end

  assign rq_ready_o = rq_ready_q;

  // Beat formation
  assign beat_sel   = '{beat_req_q.a, beat_req_q.b, beat_req_q.c};

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
    assign raw[opnd] = capture_valid_q[opnd] ? bank_data_i[capture_bank_q[opnd]] : reuse_q[opnd];

    mvu_vrf_spread u_spread (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (beat_valid_q && beat_sel[opnd].valid),
      .eew_i   (beat_sel[opnd].eew),
      .ratio_i (beat_sel[opnd].ratio),
      .part_i  (beat_sel[opnd].part),
      .sext_i  (beat_sel[opnd].sext),
      .group_i (raw[opnd]),
      .spread_o(spread[opnd])
    );
  end

  always_comb begin
    beat.slot = beat_req_q.slot;
    beat.ctx = beat_req_q.ctx;
    beat.a = beat_sel[0].valid ? spread[0] : '0;
    beat.b = beat_sel[1].valid ? spread[1] : '0;
    beat.c = beat_sel[2].valid ? spread[2] : '0;
    beat.mask = beat_req_q.mask_valid ? MASK_STEP_W'(v0_i >> beat_req_q.mask_base) : '0;
  end

  assign push = beat_valid_q && !slot_flushed(beat_req_q.slot);

  // Releases of last reads
  always_comb begin
    release_groups = '0;
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      if (beat_sel[opnd].valid && beat_sel[opnd].last) begin
        release_groups[beat_sel[opnd].group] = 1'b1;
      end
    end
    if (beat_req_q.mask_valid && beat_req_q.mask_last) begin
      release_groups[GROUP_IDX_W'(beat_req_q.mask_base>>GroupShift)] = 1'b1;
    end
  end

  assign rd_done_o.valid = push && release_groups != '0;
  assign rd_done_o.slot = beat_req_q.slot;
  assign rd_done_o.release_groups = release_groups;

  mvu_vrf_opq #(
    .DEPTH(QUEUE_DEPTH)
  ) u_opq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_i      (push),
    .push_data_i (beat),
    .pop_valid_o (opnd_valid_o),
    .pop_ready_i (opnd_ready_i),
    .pop_data_o  (opnd_o),
    .count_next_o(queue_count_next)
  );

  `MVU_ASSERT(AcceptOnlyWhenCollectorEmpty, accept |-> !coll_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(CollectorWaitsForRead, coll_valid_q |-> coll_pending_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(
      CaptureOnlyRead,
      beat_valid_q |-> (capture_valid_q & ~{beat_sel[2].read, beat_sel[1].read, beat_sel[0].read}) == '0,
      clk_i, rst_ni)
  // The sequencer withdraws a waiting request in the cycle its slot is flushed
  `MVU_ASSERT(RequestStable, rq_valid_i && !rq_ready_o && !slot_flushed(rq_i.slot
                             ) |=> rq_valid_i && $stable(rq_i) || slot_flushed($past(rq_i.slot)),
              clk_i, rst_ni)

endmodule
