// Scoreboard, pre-pass and dispatch rules of mvu_seq against a slot model
// kept from its ports. The model follows the specification's terms: the
// groups a slot may still write or has still to read, its age among the
// slots, whether its pre-pass is still open and the uops still owed to their
// units. The proofs need the model tied to the slot table and the dispatch
// buffer, so the invariants at the end name registers of mvu_seq.
`include "mvu_formal.svh"

// One proof shows the invariants at the end. The other takes them as given
// and shows the request and dispatch claims. Simulation checks all of them.
`ifdef FORMAL
`ifdef SEQ_CLAIMS
`define SEQ_INVARIANT(name, guard, claim, clk, rst_n) `MVU_ASSUME(name, guard, claim, clk, rst_n)
`define SEQ_CLAIM(name, guard, claim, clk, rst_n) `MVU_PROVE(name, guard, claim, clk, rst_n)
`else
`define SEQ_INVARIANT(name, guard, claim, clk, rst_n) `MVU_PROVE(name, guard, claim, clk, rst_n)
`define SEQ_CLAIM(name, guard, claim, clk, rst_n)
`endif
`else
`define SEQ_INVARIANT(name, guard, claim, clk, rst_n) `MVU_PROVE(name, guard, claim, clk, rst_n)
`define SEQ_CLAIM(name, guard, claim, clk, rst_n) `MVU_PROVE(name, guard, claim, clk, rst_n)
`endif

// The scoreboard and the dispatch buffer have a cover task each
`ifdef FORMAL
`ifdef SEQ_BUFFER_COVER
`define SEQ_WITNESS(name, event, clk, rst_n)
`define BUFFER_WITNESS(name, event, clk, rst_n) `MVU_WITNESS(name, event, clk, rst_n)
`else
`define SEQ_WITNESS(name, event, clk, rst_n) `MVU_WITNESS(name, event, clk, rst_n)
`define BUFFER_WITNESS(name, event, clk, rst_n)
`endif
`else
`define SEQ_WITNESS(name, event, clk, rst_n) `MVU_WITNESS(name, event, clk, rst_n)
`define BUFFER_WITNESS(name, event, clk, rst_n) `MVU_WITNESS(name, event, clk, rst_n)
`endif

module mvu_seq_check
  import mvu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of mvu_seq
    input logic                     disp_valid_i,
    input logic                     disp_ready_o,
    input uop_t                     disp_uop_i,
    input logic        [SLOT_W-1:0] disp_slot_o,
    input commit_ptr_t              commit_ptr_o,
    input logic                     retire_valid_i,
    input logic        [SLOT_W-1:0] retire_slot_i,
    input flush_t                   flush_o,

    input logic  [NUM_UNITS-1:0] unit_disp_valid_o,
    input logic  [NUM_UNITS-1:0] unit_disp_ready_i,
    input disp_t                 unit_disp_o,

    input logic    [NUM_RQ-1:0] rq_valid_i,
    input logic    [NUM_RQ-1:0] rq_ready_o,
    input op_req_t              rq_i          [NUM_RQ],
    input logic    [NUM_RQ-1:0] vrf_rq_valid_o,
    input logic    [NUM_RQ-1:0] vrf_rq_ready_i,

    input wr_done_t              wr_done_i  [NUM_WP],
    input rd_done_t              rd_done_i  [NUM_RQ],
    input logic     [NUM_WP-1:0] cpl_valid_i,
    input cpl_t                  cpl_i      [NUM_WP],

    input logic                  prepass_valid_i,
    input prepass_t              prepass_i,
    input logic                  moved_valid_i,
    input logic     [SLOT_W-1:0] moved_slot_i,

    // Slot table and scoreboard registers, for the invariants only
    input logic [ NUM_SLOTS-1:0] valid_q,
    input logic [ NUM_SLOTS-1:0] mem_q,
    input logic [ NUM_SLOTS-1:0] retired_q,
    input logic [ NUM_SLOTS-1:0] complete_q,
    input logic [ NUM_SLOTS-1:0] prepass_done_q,
    input logic [ NUM_SLOTS-1:0] fault_q,
    input logic [ NUM_SLOTS-1:0] killed_q,
    input logic [ NUM_SLOTS-1:0] older_q        [NUM_SLOTS],
    input logic [NUM_GROUPS-1:0] sb_unwritten_q [NUM_SLOTS],
    input logic [NUM_GROUPS-1:0] sb_reading_q   [NUM_SLOTS],
    input logic [NUM_GROUPS-1:0] sb_write_block_q[NUM_SLOTS],
    input logic [NUM_GROUPS-1:0] sb_read_block_q[NUM_SLOTS],
    input logic [ NUM_SLOTS-1:0] sb_hold_reads_q,
    input logic                  offer_valid_q,
    input disp_t                 offer_q,
    input logic                  skid_valid_q,
    input disp_t                 skid_q
);

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [NUM_GROUPS-1:0] group_mask_t;

  localparam int unsigned MaskGroupShift = $clog2(GROUP_W);

  // Slot events seen at the ports
  logic disp_fire;
  slot_mask_t alloc, complete, flushed, reported, cleared, faulted;

  // A compute uop is taken only while the commit pointer is clear
  assign disp_fire = disp_valid_i && disp_ready_o &&
      (disp_uop_i.unit == UNIT_LSU || !commit_ptr_o.valid);

  always_comb begin
    alloc = '0;
    complete = '0;
    reported = '0;
    cleared = '0;
    faulted = '0;
    if (disp_fire) alloc[disp_slot_o] = 1'b1;
    for (int wp = 0; wp < NUM_WP; wp++) begin
      if (cpl_valid_i[wp]) complete[cpl_i[wp].slot] = 1'b1;
    end
    if (prepass_valid_i) begin
      reported[prepass_i.slot] = 1'b1;
      cleared[prepass_i.slot]  = prepass_i.kind != PP_FAULT;
      faulted[prepass_i.slot]  = prepass_i.kind == PP_FAULT;
    end
  end

  assign flushed = flush_o.valid ? flush_o.slots : '0;

  // Slot model
  slot_mask_t live_q, live_d;
  slot_mask_t is_mem_q, is_mem_d;
  unit_e unit_q[NUM_SLOTS];
  slot_mask_t unreported_q, unreported_d;
  slot_mask_t fault_open_q, fault_open_d;
  slot_mask_t seen_kill_q, seen_kill_d;
  slot_mask_t hold_reads_q, hold_reads_d;
  slot_mask_t open;
  slot_mask_t age_q[NUM_SLOTS];
  slot_mask_t age_d[NUM_SLOTS];
  group_mask_t may_write_q[NUM_SLOTS];
  group_mask_t may_write_d[NUM_SLOTS];
  group_mask_t to_read_q[NUM_SLOTS];
  group_mask_t to_read_d[NUM_SLOTS];

  // A pre-pass is open until it reports. One that faults stays open until the
  // flush of the kill that follows it. A fault found after a kill has already
  // flushed, or in that flush cycle, answers that kill and opens nothing.
  assign open = unreported_q | fault_open_q;

  always_comb begin
    live_d = (live_q & ~complete & ~flushed) | alloc;
    unreported_d = unreported_q & ~reported & ~flushed;
    fault_open_d = (fault_open_q | (faulted & ~seen_kill_q)) & ~flushed;
    seen_kill_d = seen_kill_q;
    is_mem_d = is_mem_q;
    hold_reads_d = hold_reads_q;
    if (flush_o.valid) begin
      fault_open_d = '0;
      seen_kill_d  = seen_kill_q | live_q;
    end

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      may_write_d[slot] = may_write_q[slot];
      to_read_d[slot] = to_read_q[slot];
      age_d[slot] = age_q[slot];

      for (int wp = 0; wp < NUM_WP; wp++) begin
        if (wr_done_i[wp].valid && wr_done_i[wp].last && wr_done_i[wp].slot == SLOT_W'(slot)) begin
          may_write_d[slot][wr_done_i[wp].group] = 1'b0;
        end
      end
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        if (rd_done_i[rq].valid && rd_done_i[rq].slot == SLOT_W'(slot) && !hold_reads_q[slot]) begin
          to_read_d[slot] = to_read_d[slot] & ~rd_done_i[rq].release_groups;
        end
      end
      if (complete[slot] || flushed[slot]) begin
        may_write_d[slot] = '0;
        to_read_d[slot]   = '0;
      end

      // A new slot is younger than every other
      if (disp_fire) age_d[slot][disp_slot_o] = 1'b0;
      if (alloc[slot]) begin
        may_write_d[slot] = disp_uop_i.wr_groups;
        to_read_d[slot] = disp_uop_i.rd_groups;
        hold_reads_d[slot] = disp_uop_i.rd_hold;
        age_d[slot] = ~alloc;
        is_mem_d[slot] = disp_uop_i.unit == UNIT_LSU;
        unreported_d[slot] = disp_uop_i.unit == UNIT_LSU;
        fault_open_d[slot] = 1'b0;
        seen_kill_d[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      is_mem_q <= '0;
      unreported_q <= '0;
      fault_open_q <= '0;
      seen_kill_q <= '0;
      hold_reads_q <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        may_write_q[slot] <= '0;
        to_read_q[slot] <= '0;
        age_q[slot] <= '0;
        unit_q[slot] <= UNIT_NONE;
      end
    end else begin
      if (disp_fire) unit_q[disp_slot_o] <= disp_uop_i.unit;
      live_q <= live_d;
      is_mem_q <= is_mem_d;
      unreported_q <= unreported_d;
      fault_open_q <= fault_open_d;
      seen_kill_q <= seen_kill_d;
      hold_reads_q <= hold_reads_d;
      may_write_q <= may_write_d;
      to_read_q <= to_read_d;
      age_q <= age_d;
    end
  end

  // Uops accepted and not yet taken by their units, oldest first. Two is the
  // buffer depth of the specification, so a third would be a lost uop.
  localparam int unsigned OwedDepth = 2;

  disp_t accepted;
  disp_t owed_q[OwedDepth];
  disp_t owed_d[OwedDepth];
  logic [1:0] owed_count_q, owed_count_d;
  logic [OwedDepth-1:0] owed_keep;
  logic taken;
  slot_mask_t taken_q, taken_d;

  assign accepted.slot = disp_slot_o;
  assign accepted.uop = disp_uop_i;
  assign taken = (unit_disp_valid_o & unit_disp_ready_i) != '0;

  always_comb begin
    owed_keep[0] = owed_count_q > 2'd0 && !taken && !flushed[owed_q[0].slot];
    owed_keep[1] = owed_count_q > 2'd1 && !flushed[owed_q[1].slot];
    owed_count_d = 2'(owed_keep[0]) + 2'(owed_keep[1]) + 2'(disp_fire);
    owed_d = owed_q;

    case (owed_keep)
      2'b11: ;
      2'b01: owed_d[1] = accepted;
      2'b10: begin
        owed_d[0] = owed_q[1];
        owed_d[1] = accepted;
      end
      default: owed_d[0] = accepted;
    endcase

    taken_d = taken_q & ~alloc;
    if (taken) taken_d[unit_disp_o.slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_count_q <= '0;
      for (int entry = 0; entry < OwedDepth; entry++) owed_q[entry] <= '0;
      taken_q <= '0;
    end else begin
      owed_count_q <= owed_count_d;
      owed_q <= owed_d;
      taken_q <= taken_d;
    end
  end

  // The head is offered to its own unit, except in the flush cycle and, for a
  // memory uop, while a pre-pass fault is open
  logic [NUM_UNITS-1:0] head_offer;

  always_comb begin
    head_offer = '0;
    if (owed_count_q != '0 && !flush_o.valid &&
        !(owed_q[0].uop.unit == UNIT_LSU && fault_open_q != '0)) begin
      head_offer[owed_q[0].uop.unit] = 1'b1;
    end
  end

  // Last cycle's offer, if it was refused
  logic refused_q;
  logic [NUM_UNITS-1:0] refused_unit_q;
  disp_t refused_disp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
      refused_unit_q <= '0;
    end else begin
      refused_q <= unit_disp_valid_o != '0 && !taken;
      refused_unit_q <= unit_disp_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    refused_disp_q <= unit_disp_o;
  end

  // A flush that left an owed uop in place
  logic spared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spared_q <= 1'b0;
    end else begin
      spared_q <= flush_o.valid && owed_keep != '0;
    end
  end

  // Hazards of each request against the model
  group_mask_t older_writes[NUM_RQ];
  group_mask_t older_reads[NUM_RQ];
  logic [NUM_RQ-1:0] read_hazard, write_hazard, open_older;
  logic [GROUP_IDX_W-1:0] mask_group[NUM_RQ];

  always_comb begin
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      older_writes[rq] = '0;
      older_reads[rq] = '0;
      open_older[rq] = 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (age_q[rq_i[rq].slot][slot]) begin
          older_writes[rq] |= may_write_q[slot];
          older_reads[rq] |= to_read_q[slot];
          open_older[rq] |= open[slot];
        end
      end
      mask_group[rq] = GROUP_IDX_W'(rq_i[rq].mask_base >> MaskGroupShift);
      read_hazard[rq] = (rq_i[rq].a.valid && rq_i[rq].a.read && older_writes[rq][rq_i[rq].a.group]) ||
          (rq_i[rq].b.valid && rq_i[rq].b.read && older_writes[rq][rq_i[rq].b.group]) ||
          (rq_i[rq].c.valid && rq_i[rq].c.read && older_writes[rq][rq_i[rq].c.group]) ||
          (rq_i[rq].mask_valid && older_writes[rq][mask_group[rq]]);
      write_hazard[rq] = rq_i[rq].dst_valid &&
          (older_writes[rq][rq_i[rq].dst_group] || older_reads[rq][rq_i[rq].dst_group]);
    end
  end

  // Requests waiting at the register file, and the last cycle's payload
  logic [NUM_RQ-1:0] waiting_q, presented_q;
  op_req_t last_rq_q[NUM_RQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      presented_q <= '0;
    end else begin
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        waiting_q[rq] <= vrf_rq_valid_o[rq] && !vrf_rq_ready_i[rq] && !flushed[rq_i[rq].slot];
        presented_q[rq] <= rq_valid_i[rq] && !rq_ready_o[rq] && !flushed[rq_i[rq].slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    last_rq_q <= rq_i;
  end

  for (genvar rq = 0; rq < NUM_RQ; rq++) begin : g_rq
    `SEQ_CLAIM(NoReadBeforeOlderWrite, vrf_rq_valid_o[rq], !read_hazard[rq], clk_i, rst_ni)
    `SEQ_CLAIM(NoWriteBeforeOlderAccess, vrf_rq_valid_o[rq], !write_hazard[rq], clk_i, rst_ni)
    `SEQ_CLAIM(ApprovalHolds, waiting_q[rq], vrf_rq_valid_o[rq] || flushed[rq_i[rq].slot], clk_i,
               rst_ni)

    // Compute units write only behind cleared pre-passes. Write permission of
    // the memory units is not gated here.
    if (rq < int'(RQ_LPX)) begin : g_compute
      `SEQ_CLAIM(NoWriteBehindOpenPrepass, vrf_rq_valid_o[rq] && rq_i[rq].dst_valid, !open_older[rq],
                 clk_i, rst_ni)
    end

    // Requests come from live slots of the requester's unit and stay
    // presented, unchanged, until taken
    `MVU_ASSUME(RequestOfLiveSlot, rq_valid_i[rq], live_q[rq_i[rq].slot], clk_i, rst_ni)
    `MVU_ASSUME(RequestOfOwnUnit, rq_valid_i[rq],
                rq < int'(RQ_LPX) ? unit_q[rq_i[rq].slot] == unit_e'(rq) : is_mem_q[rq_i[rq].slot],
                clk_i, rst_ni)
    `MVU_ASSUME(RequestHeld, presented_q[rq], rq_valid_i[rq] && rq_i[rq] == last_rq_q[rq], clk_i,
                rst_ni)
    `MVU_ASSUME(ReleaseOfLiveSlot, rd_done_i[rq].valid, live_q[rd_done_i[rq].slot], clk_i, rst_ni)
  end

  `SEQ_CLAIM(NoComputeBehindOpenPrepass, disp_fire && disp_uop_i.unit != UNIT_LSU, open == '0,
             clk_i, rst_ni)

  // Dispatch to the units
  `SEQ_CLAIM(AcceptedIntoRoom, disp_fire, owed_keep != 2'b11, clk_i, rst_ni)
  `SEQ_CLAIM(HeadOfferedToItsUnit, 1'b1, unit_disp_valid_o == head_offer, clk_i, rst_ni)
  `SEQ_CLAIM(OfferOfHead, unit_disp_valid_o != '0, unit_disp_o == owed_q[0], clk_i, rst_ni)
  `SEQ_CLAIM(TakenOnce, taken, live_q[unit_disp_o.slot] && !taken_q[unit_disp_o.slot], clk_i,
             rst_ni)
  `SEQ_CLAIM(NoOfferInFlush, flush_o.valid, unit_disp_valid_o == '0, clk_i, rst_ni)
  `SEQ_CLAIM(NoMemoryOfferBehindFault, unit_disp_valid_o[UNIT_LSU], fault_open_q == '0, clk_i,
             rst_ni)
  `SEQ_CLAIM(NoComputeOfferBehindOpenPrepass,
             unit_disp_valid_o != '0 && !unit_disp_valid_o[UNIT_LSU],
             (age_q[unit_disp_o.slot] & open) == '0, clk_i, rst_ni)

  // A refused offer stays until taken. It is withdrawn only in the flush
  // cycle, or for a memory uop when a pre-pass fault opens.
  `SEQ_CLAIM(RefusedOfferHeld,
             refused_q && !flush_o.valid && !(refused_unit_q[UNIT_LSU] && fault_open_q != '0),
             unit_disp_valid_o == refused_unit_q && unit_disp_o == refused_disp_q, clk_i, rst_ni)

  for (genvar wp = 0; wp < NUM_WP; wp++) begin : g_wp
    `MVU_ASSUME(WriteOfLiveSlot, wr_done_i[wp].valid, live_q[wr_done_i[wp].slot], clk_i, rst_ni)
    `MVU_ASSUME(CompleteLiveSlot, cpl_valid_i[wp],
                live_q[cpl_i[wp].slot] && !unreported_q[cpl_i[wp].slot],
                clk_i, rst_ni)
    `MVU_ASSUME(CompleteTakenSlot, cpl_valid_i[wp], taken_q[cpl_i[wp].slot], clk_i, rst_ni)
  end

  `MVU_ASSUME(KnownUnit, disp_valid_i, 32'(disp_uop_i.unit) < NUM_UNITS, clk_i, rst_ni)
  `MVU_ASSUME(PrepassOfLiveMemSlot, prepass_valid_i,
              live_q[prepass_i.slot] && unreported_q[prepass_i.slot] && prepass_i.kind != 2'd3,
              clk_i, rst_ni)
  `MVU_ASSUME(MoveOfLiveMemSlot, moved_valid_i, live_q[moved_slot_i] && is_mem_q[moved_slot_i], clk_i,
              rst_ni)
  `MVU_ASSUME(RetireOfAnsweredSlot, retire_valid_i,
              valid_q[retire_slot_i] && !retired_q[retire_slot_i] &&
              !unreported_q[retire_slot_i], clk_i, rst_ni)

  // Reachable events, so the proofs are not vacuous
  `SEQ_WITNESS(ReadWaitsForOlderWrite, rq_valid_i[RQ_FMA] && read_hazard[RQ_FMA], clk_i, rst_ni)
  `SEQ_WITNESS(WaitingRequestApproved, presented_q[RQ_FMA] && vrf_rq_valid_o[RQ_FMA], clk_i, rst_ni)
  `SEQ_WITNESS(WriteWaitsForOlderRead, rq_valid_i[RQ_IALU] && write_hazard[RQ_IALU] &&
               !read_hazard[RQ_IALU], clk_i, rst_ni)
  `SEQ_WITNESS(ComputeBehindClearedPrepass, disp_fire && disp_uop_i.unit != UNIT_LSU &&
               (live_q & is_mem_q) != '0, clk_i, rst_ni)
  `SEQ_WITNESS(MemorySlotFlushed, flushed != '0, clk_i, rst_ni)
  `BUFFER_WITNESS(BufferFull, owed_count_q == 2'd2, clk_i, rst_ni)
  `BUFFER_WITNESS(TakeAndAcceptTogether, taken && disp_fire, clk_i, rst_ni)
  `BUFFER_WITNESS(BufferedUopFlushed, flush_o.valid && owed_count_q != '0 && owed_keep == '0,
                  clk_i, rst_ni)
  `BUFFER_WITNESS(SparedUopOfferedAgain, spared_q && unit_disp_valid_o != '0, clk_i, rst_ni)
  `BUFFER_WITNESS(MemoryOfferHeldByFault, owed_count_q != '0 && owed_q[0].uop.unit == UNIT_LSU &&
                  fault_open_q != '0, clk_i, rst_ni)

  // Model and slot table agree
  slot_mask_t age_mismatch, mask_mismatch, fold_mismatch, compute_behind_open, unit_mismatch;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      group_mask_t write_fold, read_fold;
      write_fold = '0;
      read_fold = '0;
      age_mismatch[slot] = 1'b0;
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (valid_q[slot] && valid_q[other] &&
            (age_q[slot][other] != older_q[slot][other] ||
             (slot != other && age_q[slot][other] == age_q[other][slot]) ||
             (slot == other && age_q[slot][other]))) begin
          age_mismatch[slot] = 1'b1;
        end
        if (valid_q[other] && older_q[slot][other]) begin
          write_fold |= sb_unwritten_q[other];
          read_fold |= sb_reading_q[other];
        end
      end
      mask_mismatch[slot] =
          ((may_write_q[slot] ^ (live_q[slot] ? sb_unwritten_q[slot] : '0))) != '0 ||
          ((to_read_q[slot] ^ (live_q[slot] ? sb_reading_q[slot] : '0))) != '0 ||
          (live_q[slot] && hold_reads_q[slot] != sb_hold_reads_q[slot]) ||
          (valid_q[slot] && complete_q[slot] &&
           ((sb_unwritten_q[slot] | sb_reading_q[slot])) != '0);
      compute_behind_open[slot] = live_q[slot] && !is_mem_q[slot] && (age_q[slot] & open) != '0;
      unit_mismatch[slot] = live_q[slot] && is_mem_q[slot] != (unit_q[slot] == UNIT_LSU);
      fold_mismatch[slot] = valid_q[slot] &&
          (((sb_write_block_q[slot] ^ write_fold) | (sb_read_block_q[slot] ^ read_fold))) != '0;
    end
  end

  `SEQ_INVARIANT(AgesMatch, 1'b1, age_mismatch == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(MasksMatch, 1'b1, mask_mismatch == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(FoldsMatch, 1'b1, fold_mismatch == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(LiveMatches, 1'b1, live_q == (valid_q & ~complete_q), clk_i, rst_ni)
  `SEQ_INVARIANT(MemMatches, 1'b1, ((is_mem_q ^ mem_q) & valid_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(UnreportedMatches, 1'b1, unreported_q == (valid_q & mem_q & ~prepass_done_q), clk_i,
             rst_ni)
  `SEQ_INVARIANT(AnsweredAfterReport, 1'b1,
             (valid_q & mem_q & (complete_q | retired_q) & ~prepass_done_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(FaultReported, 1'b1, (valid_q & fault_q & ~prepass_done_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(FaultsOnMemSlots, 1'b1, (valid_q & fault_q & ~mem_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(FaultsMatch, 1'b1, fault_open_q == (valid_q & mem_q & fault_q & ~killed_q), clk_i, rst_ni)
  `SEQ_INVARIANT(ReadyOfTable, disp_ready_o,
             !flush_o.valid && !(&valid_q) && (valid_q & fault_q & ~killed_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(PointerOfOpen, 1'b1, commit_ptr_o.valid == (open != '0), clk_i, rst_ni)
  `SEQ_INVARIANT(UnitsMatch, 1'b1, unit_mismatch == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(FaultBeforeKill, 1'b1, (fault_open_q & seen_kill_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(KillsMatch, 1'b1, ((seen_kill_q ^ killed_q) & live_q) == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(ComputeNotBehindOpen, 1'b1, compute_behind_open == '0, clk_i, rst_ni)

  // Model and dispatch buffer agree
  logic [OwedDepth-1:0] owed_mismatch;
  logic [NUM_UNITS-1:0] entry_offer;

  always_comb begin
    for (int entry = 0; entry < OwedDepth; entry++) begin
      owed_mismatch[entry] = owed_count_q > 2'(entry) &&
          (!live_q[owed_q[entry].slot] || taken_q[owed_q[entry].slot] ||
           unit_q[owed_q[entry].slot] != owed_q[entry].uop.unit);
    end
    entry_offer = '0;
    if (offer_valid_q && !flush_o.valid &&
        !(offer_q.uop.unit == UNIT_LSU && (valid_q & fault_q & ~killed_q) != '0)) begin
      entry_offer[offer_q.uop.unit] = 1'b1;
    end
  end

  `SEQ_INVARIANT(BufferCount, 1'b1,
             owed_count_q == (skid_valid_q ? 2'd2 : 2'(offer_valid_q)) &&
             (offer_valid_q || !skid_valid_q), clk_i, rst_ni)
  `SEQ_INVARIANT(OfferMatches, offer_valid_q, offer_q == owed_q[0], clk_i, rst_ni)
  `SEQ_INVARIANT(SkidMatches, skid_valid_q, skid_q == owed_q[1], clk_i, rst_ni)
  `SEQ_INVARIANT(OfferOfEntry, 1'b1, unit_disp_valid_o == entry_offer, clk_i, rst_ni)
  `SEQ_INVARIANT(ReadyHasRoom, disp_ready_o, !skid_valid_q, clk_i, rst_ni)
  `SEQ_INVARIANT(OwedSlotsLive, 1'b1, owed_mismatch == '0, clk_i, rst_ni)
  `SEQ_INVARIANT(OwedSlotsDiffer, owed_count_q == 2'd2, owed_q[0].slot != owed_q[1].slot, clk_i,
             rst_ni)

endmodule
