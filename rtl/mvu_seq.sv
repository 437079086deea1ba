// Sequencer with eight in-flight slots, the commit pointer and in-order
// dispatch to the units. A uop takes a free slot when it is accepted, waits in
// a two-entry dispatch buffer until its unit takes it, and keeps the slot until
// it has both retired and completed. Compute uops are held while any memory
// slot has an open pre-pass, so only memory slots can be uncommitted and a kill
// flushes nothing else. Operand requests are gated by the scoreboard in
// mvu_seq_sb.
`include "mvu_assert.svh"

module mvu_seq
  import mvu_pkg::*;
(
  input logic clk_i,
  // Assertions sample the reset synchronously through disable iff
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Issue side
  input  logic                     disp_valid_i,
  output logic                     disp_ready_o,
  input  uop_t                     disp_uop_i,
  output logic        [SLOT_W-1:0] disp_slot_o,
  output slot_info_t               slot_info_o   [NUM_SLOTS],
  output commit_ptr_t              commit_ptr_o,
  input  logic                     retire_valid_i,
  input  logic        [SLOT_W-1:0] retire_slot_i,
  input  logic                     kill_i,
  output flush_t                   flush_o,

  // Units
  output logic  [NUM_UNITS-1:0] unit_disp_valid_o,
  input  logic  [NUM_UNITS-1:0] unit_disp_ready_i,
  output disp_t                 unit_disp_o,

  // Operand requests
  input  logic    [   NUM_RQ-1:0] rq_valid_i,
  output logic    [   NUM_RQ-1:0] rq_ready_o,
  input  op_req_t                 rq_i          [   NUM_RQ],
  output logic    [   NUM_RQ-1:0] vrf_rq_valid_o,
  input  logic    [   NUM_RQ-1:0] vrf_rq_ready_i,
  output op_req_t                 vrf_rq_o      [   NUM_RQ],
  output logic    [NUM_SLOTS-1:0] slot_older_o  [NUM_SLOTS],

  // Register file and unit reports
  input wr_done_t              wr_done_i  [NUM_WP],
  input rd_done_t              rd_done_i  [NUM_RQ],
  input logic     [NUM_WP-1:0] cpl_valid_i,
  input cpl_t                  cpl_i      [NUM_WP],

  // Memory path
  input  logic                  prepass_valid_i,
  input  prepass_t              prepass_i,
  input  logic                  moved_valid_i,
  input  logic     [SLOT_W-1:0] moved_slot_i,
  output logic                  mem_idle_o
);

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;

  typedef struct packed {
    cause_e                cause;
    logic [XLEN-1:0]       tval;
    logic [ELEM_IDX_W-1:0] elem;
    logic [4:0]            fflags;
    logic                  vxsat;
    logic [XLEN-1:0]       scalar;
  } slot_result_t;

  function automatic slot_mask_t slot_bit(input logic [SLOT_W-1:0] slot);
    return slot_mask_t'(1) << slot;
  endfunction

  // Slot table
  slot_mask_t valid_q, valid_d;
  slot_mask_t mem_q, mem_d;
  slot_mask_t retired_q, retired_d;
  slot_mask_t complete_q, complete_d;
  slot_mask_t prepass_done_q, prepass_done_d;
  slot_mask_t fault_q, fault_d;
  slot_mask_t trim_q, trim_d;
  slot_mask_t moved_q, moved_d;
  slot_mask_t killed_q, killed_d;
  slot_mask_t older_q[NUM_SLOTS];
  slot_mask_t older_d[NUM_SLOTS];
  // Live age rows have registers of their own because the register file's
  // arbiters decide on them in the same cycle.
  slot_mask_t live_older_q[NUM_SLOTS];
  slot_result_t result_q[NUM_SLOTS];
  slot_result_t result_d[NUM_SLOTS];

  // Kill, registered at the port
  logic kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= kill_i;
    end
  end

  // Commit pointer and kill flush of a table state. A faulted slot can stay
  // valid after its kill while it writes the elements below the fault, and then
  // it must neither hold dispatch nor cut the retire table at the next kill.
  typedef struct packed {
    commit_ptr_t ptr;
    slot_mask_t  slots;
    slot_mask_t  flush;
  } pointer_t;

  function automatic pointer_t pointer_of(input slot_mask_t valid, input slot_mask_t mem,
                                          input slot_mask_t prepass_done, input slot_mask_t fault,
                                          input slot_mask_t killed, input slot_mask_t moved,
                                          input slot_mask_t older[NUM_SLOTS]);
    slot_mask_t trap_open;
    slot_mask_t open_prepass;
    slot_mask_t pointer;
    slot_mask_t younger;
    pointer_t   result;

    trap_open = valid & fault & ~killed;
    open_prepass = valid & mem & (~prepass_done | trap_open);
    result = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      pointer[slot] = open_prepass[slot] && ((open_prepass & older[slot]) == '0);
      if (pointer[slot]) begin
        result.ptr.slot = SLOT_W'(slot);
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      younger[slot] = valid[slot] && ((older[slot] & pointer) != '0);
    end
    result.slots = pointer;
    result.ptr.valid = open_prepass != '0;
    result.ptr.committed = (pointer & (moved | fault)) != '0;

    // No pointer, nothing flushed
    if (result.ptr.valid) begin
      result.flush = younger | (result.ptr.committed ? '0 : pointer);
    end
    return result;
  endfunction

  // The pointer and the flush are registered from the next table state because
  // the issue unit, the register file and both memory units use them deep in
  // their control. Moves raised in the kill_i cycle are already in moved_d, so
  // their slots count as committed.
  pointer_t pointer_d;
  commit_ptr_t commit_ptr_q;
  slot_mask_t flush_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q  <= '0;
      flush_slots_q <= '0;
    end else begin
      commit_ptr_q  <= pointer_d.ptr;
      flush_slots_q <= kill_i ? pointer_d.flush : '0;
    end
  end

  assign commit_ptr_o = commit_ptr_q;
  assign flush_o.valid = kill_q;
  assign flush_o.slots = flush_slots_q;

  // Free slot choice
  logic [SLOT_W-1:0] free_first;

  always_comb begin
    free_first = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_first = SLOT_W'(slot);
      end
    end
  end

  assign disp_slot_o = free_first;

  // Accept from mvu_issue. The ready is a register that cannot look at the uop,
  // so a compute uop also waits for a clear commit pointer (mvu_issue applies
  // the same rule).
  logic ready_d, ready_q;
  logic uop_is_mem;
  logic disp_fire;

  assign uop_is_mem = (disp_uop_i.unit == UNIT_LSU);
  assign disp_fire = disp_valid_i && ready_q && (uop_is_mem || !commit_ptr_q.valid);
  assign disp_ready_o = ready_q;

  // Dispatch buffer, offer and skid
  logic offer_valid_d, offer_valid_q;
  logic [NUM_UNITS-1:0] offer_unit_d, offer_unit_q;
  disp_t offer_d, offer_q;
  logic skid_valid_d, skid_valid_q;
  logic skid_load;
  disp_t skid_q;
  disp_t incoming;
  logic offer_taken;
  logic offer_stays;
  logic skid_stays;
  slot_mask_t flush_set;

  assign incoming.slot = disp_slot_o;
  assign incoming.uop = disp_uop_i;

  assign offer_taken = (offer_unit_q & unit_disp_ready_i) != '0;
  assign offer_stays = offer_valid_q && !offer_taken && !flush_set[offer_q.slot];
  assign skid_stays = skid_valid_q && !flush_set[skid_q.slot];

  always_comb begin
    offer_valid_d = offer_stays || skid_stays || disp_fire;
    offer_d = offer_q;
    skid_valid_d = 1'b0;
    skid_load = 1'b0;
    if (offer_stays) begin
      skid_valid_d = skid_stays || disp_fire;
      skid_load = !skid_stays;
    end else if (skid_stays) begin
      offer_d = skid_q;
      skid_valid_d = disp_fire;
      skid_load = 1'b1;
    end else begin
      offer_d = incoming;
    end
  end

  // Nothing is offered in the flush cycle. A memory uop is also held while a
  // pre-pass fault is open because mvu_lsu_addr has already dropped every
  // younger instruction.
  logic fault_next;

  assign fault_next = (valid_d & fault_d & ~killed_d) != '0;

  always_comb begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      offer_unit_d[unit] = offer_valid_d && !kill_i && (offer_d.uop.unit == unit_e'(unit)) &&
          !(fault_next && unit_e'(unit) == UNIT_LSU);
    end
  end

  assign unit_disp_valid_o = offer_unit_q;
  assign unit_disp_o = offer_q;

  // Slot events
  slot_mask_t alloc_set;
  slot_mask_t retire_set;
  slot_mask_t complete_set;
  slot_mask_t prepass_set;
  slot_mask_t moved_set;
  slot_mask_t release_set;

  always_comb begin
    complete_set = '0;
    for (int wp = 0; wp < NUM_WP; wp++) begin
      if (cpl_valid_i[wp]) begin
        complete_set = complete_set | slot_bit(cpl_i[wp].slot);
      end
    end
  end

  assign alloc_set = disp_fire ? slot_bit(disp_slot_o) : '0;
  assign retire_set = retire_valid_i ? slot_bit(retire_slot_i) : '0;
  assign prepass_set = prepass_valid_i ? slot_bit(prepass_i.slot) : '0;
  assign moved_set = moved_valid_i ? slot_bit(moved_slot_i) : '0;
  assign flush_set = kill_q ? flush_slots_q : '0;

  // A faulted slot stays until it has seen a kill. As the commit pointer it
  // makes the kill after its trap flush everything younger, even uops that were
  // decoded but never dispatched.
  assign release_set = valid_q & (retired_q | retire_set) & (complete_q | complete_set) &
      (~fault_q | killed_q);

  // Slot next state
  always_comb begin
    valid_d = (valid_q & ~release_set & ~flush_set) | alloc_set;
    mem_d = mem_q;
    retired_d = retired_q | retire_set;
    complete_d = complete_q | complete_set;
    prepass_done_d = prepass_done_q | prepass_set;
    fault_d = fault_q;
    trim_d = trim_q;
    moved_d = moved_q | moved_set;
    killed_d = kill_q ? (killed_q | valid_q) : killed_q;
    result_d = result_q;

    if (prepass_valid_i) begin
      fault_d[prepass_i.slot] = (prepass_i.kind == PP_FAULT);
      trim_d[prepass_i.slot] = (prepass_i.kind == PP_TRIM);
      result_d[prepass_i.slot].cause = prepass_i.cause;
      result_d[prepass_i.slot].tval = prepass_i.tval;
      result_d[prepass_i.slot].elem = prepass_i.elem;
    end

    for (int wp = 0; wp < NUM_WP; wp++) begin
      if (cpl_valid_i[wp]) begin
        result_d[cpl_i[wp].slot].fflags = cpl_i[wp].fflags;
        result_d[cpl_i[wp].slot].vxsat  = cpl_i[wp].vxsat;
        result_d[cpl_i[wp].slot].scalar = cpl_i[wp].scalar;
      end
    end

    if (disp_fire) begin
      mem_d[disp_slot_o] = uop_is_mem;
      retired_d[disp_slot_o] = 1'b0;
      complete_d[disp_slot_o] = 1'b0;
      prepass_done_d[disp_slot_o] = 1'b0;
      fault_d[disp_slot_o] = 1'b0;
      trim_d[disp_slot_o] = 1'b0;
      moved_d[disp_slot_o] = 1'b0;
      killed_d[disp_slot_o] = 1'b0;
      result_d[disp_slot_o] = '0;
    end
  end

  // Age matrix, row per slot
  always_comb begin
    for (int row = 0; row < NUM_SLOTS; row++) begin
      older_d[row] = older_q[row];
      if (disp_fire) begin
        older_d[row][disp_slot_o] = 1'b0;
      end
    end
    if (disp_fire) begin
      older_d[disp_slot_o] = valid_q;
    end
  end

  assign pointer_d = pointer_of(valid_d, mem_d, prepass_done_d, fault_d, killed_d, moved_d, older_d);

  // Ready for the next cycle
  assign ready_d = !kill_i && !skid_valid_d && !(&valid_d) && !fault_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      mem_q <= '0;
      retired_q <= '0;
      complete_q <= '0;
      prepass_done_q <= '0;
      fault_q <= '0;
      trim_q <= '0;
      moved_q <= '0;
      killed_q <= '0;
      ready_q <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_unit_q <= '0;
      skid_valid_q <= 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        older_q[slot]      <= '0;
        live_older_q[slot] <= '0;
        result_q[slot]     <= '0;
      end
    end else begin
      valid_q <= valid_d;
      mem_q <= mem_d;
      retired_q <= retired_d;
      complete_q <= complete_d;
      prepass_done_q <= prepass_done_d;
      fault_q <= fault_d;
      trim_q <= trim_d;
      moved_q <= moved_d;
      killed_q <= killed_d;
      ready_q <= ready_d;
      offer_valid_q <= offer_valid_d;
      offer_unit_q <= offer_unit_d;
      skid_valid_q <= skid_valid_d;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        older_q[slot]      <= older_d[slot];
        live_older_q[slot] <= older_d[slot] & valid_d;
        result_q[slot]     <= result_d[slot];
      end
    end
  end

  // Buffer payloads, no reset
  always_ff @(posedge clk_i) begin
    if (offer_valid_d && !offer_stays) offer_q <= offer_d;
    if (skid_load) skid_q <= incoming;
  end

  // Table outputs
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_info_o[slot].valid = valid_q[slot];
      slot_info_o[slot].complete = complete_q[slot];
      slot_info_o[slot].prepass_done = prepass_done_q[slot];
      slot_info_o[slot].fault = fault_q[slot];
      slot_info_o[slot].trim = trim_q[slot];
      slot_info_o[slot].cause = result_q[slot].cause;
      slot_info_o[slot].tval = result_q[slot].tval;
      slot_info_o[slot].elem = result_q[slot].elem;
      slot_info_o[slot].fflags = result_q[slot].fflags;
      slot_info_o[slot].vxsat = result_q[slot].vxsat;
      slot_info_o[slot].scalar = result_q[slot].scalar;
      slot_older_o[slot] = live_older_q[slot];
    end
  end

  assign mem_idle_o = ((valid_q & mem_q) == '0);

  // Scoreboard
  mvu_seq_sb u_sb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_valid_q_i   (valid_q),
      .slot_older_q_i   (older_q),
      .slot_valid_d_i   (valid_d),
      .slot_older_d_i   (older_d),
      .alloc_valid_i    (disp_fire),
      .alloc_slot_i     (disp_slot_o),
      .alloc_rd_groups_i(disp_uop_i.rd_groups),
      .alloc_rd_hold_i  (disp_uop_i.rd_hold),
      .alloc_wr_groups_i(disp_uop_i.wr_groups),
      .complete_set_i   (complete_set),
      .flush_set_i      (flush_set),
      .wr_done_i        (wr_done_i),
      .rd_done_i        (rd_done_i),
      .rq_valid_i       (rq_valid_i),
      .rq_ready_o       (rq_ready_o),
      .rq_i             (rq_i),
      .vrf_rq_valid_o   (vrf_rq_valid_o),
      .vrf_rq_ready_i   (vrf_rq_ready_i),
      .vrf_rq_o         (vrf_rq_o)
  );

  // Ages
`ifndef SYNTHESIS
  logic live_older_error;
  always_comb begin
    live_older_error = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (live_older_q[slot] != (older_q[slot] & valid_q)) live_older_error = 1'b1;
    end
  end

  logic age_error;
  always_comb begin
    age_error = 1'b0;
    for (int row = 0; row < NUM_SLOTS; row++) begin
      for (int col = 0; col < NUM_SLOTS; col++) begin
        if (valid_q[row] && valid_q[col]) begin
          if (row == col && older_q[row][col]) age_error = 1'b1;
          if (row != col && (older_q[row][col] == older_q[col][row])) age_error = 1'b1;
        end
      end
    end
  end

  logic any_fault;
  assign any_fault = (valid_q & fault_q & ~killed_q) != '0;

  logic [NUM_UNITS-1:0] offer_expected;
  always_comb begin
    offer_expected = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      offer_expected[unit] = offer_valid_q && !kill_q && (offer_q.uop.unit == unit_e'(unit)) &&
          !(any_fault && unit_e'(unit) == UNIT_LSU);
    end
  end

  // Refused offer stays stable
  logic offer_waits;
  assign offer_waits = unit_disp_valid_o != '0 && !offer_taken && !kill_i &&
      !(fault_next && unit_disp_valid_o[UNIT_LSU]);

  logic [NUM_WP-1:0] cpl_collision;
  always_comb begin
    cpl_collision = '0;
    for (int wp = 0; wp < NUM_WP; wp++) begin
      for (int other = 0; other < wp; other++) begin
        if (cpl_valid_i[wp] && cpl_valid_i[other] && cpl_i[wp].slot == cpl_i[other].slot) begin
          cpl_collision[wp] = 1'b1;
        end
      end
    end
  end
`endif

  `MVU_ASSERT(AgesConsistent, !age_error, clk_i, rst_ni)
  `MVU_ASSERT(LiveAgesOfTable, !live_older_error, clk_i, rst_ni)
  `MVU_ASSERT(PointerOneHot, $onehot0(pointer_d.slots), clk_i, rst_ni)
  `MVU_ASSERT(PointerOfTable,
              pointer_of(
                  valid_q, mem_q, prepass_done_q, fault_q, killed_q, moved_q, older_q
              ).ptr == commit_ptr_q, clk_i, rst_ni)
  `MVU_ASSERT(FlushOfTable,
              flush_slots_q == (kill_q ? pointer_of(
                  valid_q, mem_q, prepass_done_q, fault_q, killed_q, moved_q, older_q
              ).flush : '0), clk_i, rst_ni)
  `MVU_ASSERT(OneUnitOffered, $onehot0(unit_disp_valid_o), clk_i, rst_ni)

  // Dispatch rules
  `MVU_ASSERT(KnownUnit, disp_valid_i |-> 32'(disp_uop_i.unit) < NUM_UNITS, clk_i, rst_ni)
  `MVU_ASSERT(ReadyOfTable, ready_q |-> !kill_q && !(&valid_q) && !any_fault, clk_i, rst_ni)
  `MVU_ASSERT(DispatchIntoFreeSlot, disp_fire |-> !valid_q[disp_slot_o], clk_i, rst_ni)
  `MVU_ASSERT(NoDispatchAfterFault, disp_fire |-> !any_fault, clk_i, rst_ni)
  `MVU_ASSERT(ComputeIsCommitted,
              disp_fire && !uop_is_mem |-> !pointer_of(
                  valid_q, mem_q, prepass_done_q, fault_q, killed_q, moved_q, older_q
              ).ptr.valid, clk_i, rst_ni)

  // Dispatch buffer
  `MVU_ASSERT(BufferHasRoom, disp_fire |-> !skid_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(SkidBehindOffer,
              skid_valid_q |-> offer_valid_q && older_q[skid_q.slot][offer_q.slot], clk_i, rst_ni)
  `MVU_ASSERT(OfferOfLiveSlot,
              offer_valid_q |-> valid_q[offer_q.slot] && !complete_q[offer_q.slot], clk_i, rst_ni)
  `MVU_ASSERT(SkidOfLiveSlot, skid_valid_q |-> valid_q[skid_q.slot] && !complete_q[skid_q.slot],
              clk_i, rst_ni)
  `MVU_ASSERT(OfferOfEntry, unit_disp_valid_o == offer_expected, clk_i, rst_ni)
  `MVU_ASSERT(OfferHeld, offer_waits |=> $stable({unit_disp_valid_o, unit_disp_o}), clk_i, rst_ni)

  // Slot events on live slots
  `MVU_ASSERT(RetireLiveSlot,
              retire_valid_i |-> valid_q[retire_slot_i] && !retired_q[retire_slot_i], clk_i, rst_ni)
  `MVU_ASSERT(CompleteLiveSlot, (complete_set & ~(valid_q & ~complete_q)) == '0, clk_i, rst_ni)
  `MVU_ASSERT(CompleteOncePerCycle, cpl_collision == '0, clk_i, rst_ni)
  `MVU_ASSERT(
      PrepassLiveMemSlot,
      prepass_valid_i |-> valid_q[prepass_i.slot] && mem_q[prepass_i.slot] && !prepass_done_q[prepass_i.slot],
      clk_i, rst_ni)
  `MVU_ASSERT(MovedLiveMemSlot, moved_valid_i |-> valid_q[moved_slot_i] && mem_q[moved_slot_i],
              clk_i, rst_ni)

  // Kill
  `MVU_ASSERT(NoDispatchInFlush, disp_fire |-> !kill_q, clk_i, rst_ni)
  `MVU_ASSERT(NoMoveOfFlushedSlot, moved_valid_i |-> !flush_set[moved_slot_i], clk_i, rst_ni)
  `MVU_ASSERT(FlushOnlyMemSlots, (flush_set & ~(valid_q & mem_q)) == '0, clk_i, rst_ni)
  `MVU_ASSERT(FlushNothingRetired, (flush_set & retired_q) == '0, clk_i, rst_ni)
  `MVU_ASSERT(FlushNothingMoved, (flush_set & moved_q) == '0, clk_i, rst_ni)

  // Outputs known
  `MVU_ASSERT_KNOWN(DispReadyKnown, disp_ready_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(UnitDispValidKnown, unit_disp_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(VrfRequestValidKnown, vrf_rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CommitPointerKnown, commit_ptr_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(FlushKnown, flush_o, clk_i, rst_ni)

endmodule
