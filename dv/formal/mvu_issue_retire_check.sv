// In-order responses of mvu_issue_retire against a queue of the entries
// still owed a response, cut at a kill as the specification says. The proofs
// need the queue tied to the table, so the last checks name its registers.
`include "mvu_formal.svh"

module mvu_issue_retire_check
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input rt_entry_t         push_entry_i,
    input logic              full_o,
    input logic              empty_o,
    input slot_info_t        slot_info_i   [NUM_SLOTS],
    input commit_ptr_t       commit_ptr_i,
    input logic              kill_i,
    input logic              kill_done_i,
    input logic              resp_valid_o,
    input logic              resp_ready_i,
    input resp_t             resp_o,
    input logic              retire_valid_o,
    input logic [SLOT_W-1:0] retire_slot_o,

    // Table registers, for the invariants only
    input rt_entry_t                     entries_q[RT_DEPTH],
    input logic      [$clog2(RT_DEPTH):0] head_q,
    input logic      [$clog2(RT_DEPTH):0] tail_q,
    input logic                          block_q
);

  localparam int unsigned IndexW = $clog2(RT_DEPTH);
  localparam int unsigned CountW = IndexW + 1;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    entry_kind_e       kind;
    logic [SLOT_W-1:0] slot;
    logic              mem;
  } owed_t;

  function automatic owed_t owed_of(input rt_entry_t entry);
    owed_of.tag  = entry.tag;
    owed_of.kind = entry.kind;
    owed_of.slot = entry.slot;
    owed_of.mem  = entry.mem;
  endfunction

  // Entries owed a response, oldest first
  owed_t owed_q[RT_DEPTH];
  owed_t owed_d[RT_DEPTH];
  logic [CountW-1:0] count_q, count_d;
  logic blocked_q, blocked_d;

  // Head entry
  owed_t head;
  slot_info_t head_slot;
  logic head_ready, head_trap, fire;

  assign head = owed_q[0];
  assign head_slot = slot_info_i[head.slot];

  always_comb begin
    head_ready = 1'b1;
    head_trap  = head.kind == KIND_TRAP;
    if (head.kind == KIND_VECTOR && head.mem) begin
      head_ready = head_slot.valid && (head_slot.prepass_done || head_slot.fault);
      head_trap  = head_slot.fault;
    end else if (head.kind == KIND_VECTOR) begin
      head_ready = head_slot.valid && head_slot.complete;
    end
  end

  assign fire = resp_valid_o && resp_ready_i;

  // Position of the commit pointer's entry
  logic pointer_found;
  logic [CountW-1:0] pointer_index;

  always_comb begin
    pointer_found = 1'b0;
    pointer_index = '0;
    for (int index = 0; index < RT_DEPTH; index++) begin
      if (CountW'(index) < count_q && owed_q[index].kind == KIND_VECTOR &&
          owed_q[index].slot == commit_ptr_i.slot) begin
        pointer_found = 1'b1;
        pointer_index = CountW'(index);
      end
    end
  end

  // Queue update: a kill cuts the tail, a response leaves at the head and a
  // new entry joins behind what is left. A cut that leaves nothing still
  // counts the head that responds in that cycle.
  always_comb begin
    owed_d = owed_q;
    count_d = count_q;

    if (kill_i && (blocked_q || (fire && head_trap))) begin
      count_d = CountW'(fire);
    end else if (kill_i && commit_ptr_i.valid) begin
      count_d = pointer_found ? pointer_index + CountW'(commit_ptr_i.committed) : CountW'(fire);
    end

    if (fire) begin
      for (int index = 0; index + 1 < RT_DEPTH; index++) begin
        owed_d[index] = owed_q[index+1];
      end
      count_d = count_d - 1'b1;
    end

    if (push_i) begin
      owed_d[count_d[IndexW-1:0]] = owed_of(push_entry_i);
      count_d = count_d + 1'b1;
    end

    blocked_d = (blocked_q || (fire && head_trap)) && !kill_done_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      blocked_q <= 1'b0;
    end else begin
      count_q   <= count_d;
      blocked_q <= blocked_d;
    end
  end

  always_ff @(posedge clk_i) begin
    owed_q <= owed_d;
  end

  // Responses
  `MVU_PROVE(ResponseWhenHeadReady, 1'b1,
             resp_valid_o == (count_q != '0 && head_ready && !blocked_q), clk_i, rst_ni)
  `MVU_PROVE(ResponseOfHead, resp_valid_o, resp_o.tag == head.tag && resp_o.trap == head_trap,
             clk_i, rst_ni)
  `MVU_PROVE(RetireOfHead, 1'b1,
             retire_valid_o == (fire && head.kind == KIND_VECTOR) &&
             (!retire_valid_o || retire_slot_o == head.slot), clk_i, rst_ni)
  `MVU_PROVE(EmptyWhenNothingOwed, 1'b1, empty_o == (count_q == '0), clk_i, rst_ni)
  `MVU_PROVE(FullWhenAllOwed, 1'b1, full_o == (count_q == CountW'(RT_DEPTH)), clk_i, rst_ni)

  // Reachable events, so the proof is not vacuous
  `MVU_WITNESS(TableHoldsFour, count_q >= CountW'(4), clk_i, rst_ni)
  `MVU_WITNESS(KillCutsTable, kill_i && commit_ptr_i.valid && pointer_found &&
               count_q > pointer_index + CountW'(commit_ptr_i.committed) + CountW'(1), clk_i, rst_ni)
  `MVU_WITNESS(TrapBlocksResponses, blocked_q && count_q > CountW'(1), clk_i, rst_ni)
  `MVU_WITNESS(MemoryResponds, fire && head.kind == KIND_VECTOR && head.mem && !head_trap, clk_i,
               rst_ni)

  // The commit pointer names a memory slot whose pre-pass is open or faulted. The
  // issue unit pushes only into room, never in the kill cycle, and a slot is
  // in at most one entry.
  logic slot_owed;

  always_comb begin
    slot_owed = 1'b0;
    for (int index = 0; index < RT_DEPTH; index++) begin
      if (CountW'(index) < count_q && owed_q[index].kind == KIND_VECTOR &&
          owed_q[index].slot == push_entry_i.slot) begin
        slot_owed = 1'b1;
      end
    end
  end

  `MVU_ASSUME(PointerOpen, commit_ptr_i.valid,
              slot_info_i[commit_ptr_i.slot].valid &&
              (!slot_info_i[commit_ptr_i.slot].prepass_done || slot_info_i[commit_ptr_i.slot].fault) &&
              (!pointer_found || owed_q[pointer_index[IndexW-1:0]].mem), clk_i, rst_ni)
  `MVU_ASSUME(PushIntoRoom, push_i, count_q != CountW'(RT_DEPTH) && !kill_i, clk_i, rst_ni)
  `MVU_ASSUME(PushFreshSlot, push_i && push_entry_i.kind == KIND_VECTOR, !slot_owed, clk_i, rst_ni)

  // Queue and table agree
  logic [RT_DEPTH-1:0] entry_mismatch, slot_repeated;

  always_comb begin
    for (int index = 0; index < RT_DEPTH; index++) begin
      entry_mismatch[index] = CountW'(index) < count_q &&
          owed_of(entries_q[IndexW'(head_q[IndexW-1:0] + IndexW'(index))]) != owed_q[index];
      slot_repeated[index] = 1'b0;
      for (int other = 0; other < index; other++) begin
        if (CountW'(index) < count_q && owed_q[index].kind == KIND_VECTOR &&
            owed_q[other].kind == KIND_VECTOR && owed_q[index].slot == owed_q[other].slot) begin
          slot_repeated[index] = 1'b1;
        end
      end
    end
  end

  `MVU_PROVE(CountInRange, 1'b1, count_q <= CountW'(RT_DEPTH), clk_i, rst_ni)
  `MVU_PROVE(SlotsOwedOnce, 1'b1, slot_repeated == '0, clk_i, rst_ni)
  `MVU_PROVE(CountsMatch, 1'b1, CountW'(tail_q - head_q) == count_q, clk_i, rst_ni)
  `MVU_PROVE(EntriesMatch, 1'b1, entry_mismatch == '0, clk_i, rst_ni)
  `MVU_PROVE(BlocksMatch, 1'b1, block_q == blocked_q, clk_i, rst_ni)

endmodule
