// Data-phase engine of the address unit. We take resolved translation buffer
// runs from the head in order, drop those of dead or flushed instructions and
// turn the rest into physical byte runs for mvu_lsu_data. An unmasked
// unit-stride segment access leaves in the runs planned at dispatch, each sent
// when its first field element resolves, and the entries behind it are only
// counted off. The field elements of a masked one are joined into a run while
// they stay physically contiguous, for at most 16 lines and never past a 4 KiB
// boundary, and its first run ends at its first line boundary.
`include "mvu_assert.svh"

module mvu_lsu_addr_send
  import mvu_pkg::*;
#(
    parameter  int unsigned TB_DEPTH = 8,
    localparam int unsigned TbPtrW   = $clog2(TB_DEPTH) + 1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Instruction table and translation buffer
    // Only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_insn_t                 insn_i         [NUM_SLOTS],
    input  tb_entry_t                 tb_i           [ TB_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_SLOTS-1:0] insn_dead_i,
    input  logic      [NUM_SLOTS-1:0] insn_sent_i,
    input  logic      [NUM_SLOTS-1:0] insn_elem_i,
    input  logic      [NUM_SLOTS-1:0] insn_ordered_i,
    input  logic      [NUM_SLOTS-1:0] insn_seg_i,
    input  logic      [          2:0] insn_nf_i      [NUM_SLOTS],
    input  logic      [          1:0] insn_reg_step_i[NUM_SLOTS],
    output logic      [   TbPtrW-1:0] tb_head_o,

    // Planned runs of unmasked unit-stride segment accesses
    input logic [ TXN_BYTES_W-1:0] plan_first_bytes_i[NUM_SLOTS],
    input logic [SEG_OFFSET_W-1:0] plan_first_last_i [NUM_SLOTS],
    input logic [ TXN_BYTES_W-1:0] plan_rest_bytes_i [NUM_SLOTS],

    // Resolution of this cycle
    input logic        [TbPtrW-1:0] tb_res_i,
    input logic                     res_go_i,
    input tb_outcome_e              res_outcome_i,
    input logic                     res_take_i,
    input logic        [ PPN_W-1:0] res_ppn_i,
    input logic                     res_huge_i,

    // Head and last run sent
    output logic              send_o,
    output logic [SLOT_W-1:0] send_insn_o,
    output logic              close_o,
    output logic [SLOT_W-1:0] close_insn_o,

    // Runs to the data unit
    output logic     txn_valid_o,
    input  logic     txn_ready_i,
    output mem_txn_t txn_o
);

  localparam int unsigned TbIdxW = $clog2(TB_DEPTH);

  typedef logic [TbIdxW-1:0] tb_idx_t;

  function automatic logic slot_flushed(input flush_t flush, input logic [SLOT_W-1:0] slot);
    return flush.valid && flush.slots[slot];
  endfunction

  function automatic logic [XLEN-1:0] scale(input logic [VL_W-1:0] count, input vsew_e eew);
    return XLEN'(count) << eew;
  endfunction

  function automatic logic [1:0] field_bits(input logic [2:0] nf);
    if (nf == 3'd0) return 2'd0;
    if (nf == 3'd1) return 2'd1;
    if (nf <= 3'd3) return 2'd2;
    return 2'd3;
  endfunction

  logic [TbPtrW-1:0] tb_head_q;
  logic txn_valid_q;
  mem_txn_t txn_q;

  // Head run
  tb_idx_t head_tb_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tb_entry_t head_entry;
  lsu_insn_t head_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_go, data_drop, data_send, head_resolving, head_out_any, head_move;
  tb_outcome_e head_outcome;
  logic [PPN_W-1:0] head_ppn;
  logic head_huge;
  mem_txn_t txn_new;

  // The head run may be the one resolving in this cycle, with its translation
  // still on the response port.
  assign head_tb_idx = tb_head_q[TbIdxW-1:0];
  assign head_entry = tb_i[head_tb_idx];
  assign head_insn = insn_i[head_entry.insn];
  assign head_resolving = tb_head_q == tb_res_i;
  assign head_outcome = head_resolving ? res_outcome_i : head_entry.outcome;
  assign head_ppn = head_resolving && res_take_i ? res_ppn_i : head_entry.ppn;
  assign head_huge = head_resolving && res_take_i ? res_huge_i : head_entry.huge_page;
  assign data_go = !head_resolving || res_go_i;
  assign data_drop = data_go && (head_outcome == TB_DROP ||
      insn_dead_i[head_entry.insn] || slot_flushed(
      flush_i, head_insn.slot
  ));

  // Field element position
  logic head_elem, head_seg;
  logic [1:0] head_field_bits;
  logic [VL_W-1:0] head_index;
  logic [2:0] head_field;
  logic [VREG_W-1:0] head_field_reg;

  assign head_elem = insn_elem_i[head_entry.insn];
  assign head_seg = insn_seg_i[head_entry.insn];
  assign head_field_bits = field_bits(insn_nf_i[head_entry.insn]);
  assign head_index = head_entry.first_elem >> head_field_bits;
  assign head_field = 3'(head_entry.first_elem) & 3'((4'd1 << head_field_bits) - 1'b1);
  assign head_field_reg = head_insn.vreg +
      VREG_W'(VREG_W'(head_field) << insn_reg_step_i[head_entry.insn]);

  always_comb begin
    logic [PADDR_W-1:0] phys;
    if (head_huge) begin
      phys = {head_ppn[PPN_W-1:HUGE_OFFSET_W-PAGE_OFFSET_W], head_entry.vaddr[HUGE_OFFSET_W-1:0]};
    end else begin
      phys = {head_ppn, head_entry.vaddr[PAGE_OFFSET_W-1:0]};
    end
    txn_new = '0;
    txn_new.slot = head_insn.slot;
    txn_new.store = head_insn.store;
    txn_new.masked = head_insn.masked;
    txn_new.eew = head_insn.eew;
    txn_new.vreg = head_insn.vreg;
    txn_new.first = !insn_sent_i[head_entry.insn];
    if (head_move) begin
      txn_new.addr = phys;
      txn_new.nbytes =
          TXN_BYTES_W'(scale(head_entry.end_elem - head_entry.first_elem, head_insn.eew));
      txn_new.vrf_byte = VRF_BYTE_W'({head_insn.vreg, 6'b0}) +
          VRF_BYTE_W'(scale(head_entry.first_elem, head_insn.eew));
      txn_new.last = head_entry.last;
      if (head_elem) begin
        txn_new.vreg = head_seg ? head_insn.vreg : head_field_reg;
        txn_new.nbytes = TXN_BYTES_W'(1) << head_insn.eew;
        txn_new.vrf_byte = VRF_BYTE_W'({head_field_reg, 6'b0}) +
            VRF_BYTE_W'(scale(head_index, head_insn.eew));
        txn_new.ordered = insn_ordered_i[head_entry.insn];
      end
    end else begin
      txn_new.last = 1'b1;
    end
    txn_new.seg = head_seg;
    txn_new.seg_nf = insn_nf_i[head_entry.insn];
    txn_new.seg_step = insn_reg_step_i[head_entry.insn];
    txn_new.seg_field = head_field;
    txn_new.seg_first = SEG_OFFSET_W'(scale(head_index, head_insn.eew));
    txn_new.seg_last = SEG_OFFSET_W'(scale(head_index, head_insn.eew));
  end

  // Entries of a planned run already sent
  logic cover_valid_q;
  logic [SLOT_W-1:0] cover_insn_q, cover_slot_q;
  logic [VL_W-1:0] cover_left_q;
  logic cover_dead, head_covered, head_absorb;

  assign cover_dead = insn_dead_i[cover_insn_q] || slot_flushed(flush_i, cover_slot_q);
  assign head_covered = cover_valid_q && !cover_dead && cover_insn_q == head_entry.insn;
  assign head_move = head_outcome == TB_MOVE && !head_covered;

  // Planned run of this head
  logic head_planned;
  logic [TXN_BYTES_W-1:0] plan_bytes;
  logic [SEG_OFFSET_W-1:0] plan_last;
  logic [VL_W-1:0] plan_elems;

  assign head_planned = head_seg && !head_insn.masked;
  assign plan_bytes = txn_new.first ? plan_first_bytes_i[head_entry.insn] :
      plan_rest_bytes_i[head_entry.insn];
  assign plan_last = txn_new.first ? plan_first_last_i[head_entry.insn] : SEG_OFFSET_W'(scale(
      head_insn.vl - 1'b1, head_insn.eew
  ));
  assign plan_elems = VL_W'(plan_bytes >> head_insn.eew);

  // Segment run being joined
  logic join_valid_q, join_full_q;
  logic [SLOT_W-1:0] join_insn_q;
  mem_txn_t join_q;
  logic [PADDR_W-1:0] join_end_q, new_end;
  logic join_dead, join_leave, out_free, start_full, join_full;
  logic head_live, head_join, head_fold, head_start;

  assign head_live = data_go && !data_drop;
  assign out_free = !txn_valid_q || txn_ready_i;
  assign new_end = txn_new.addr + PADDR_W'(txn_new.nbytes);

  // Join ends at burst boundaries, and the first run at its first line end
  assign start_full = head_planned || txn_new.last || new_end[11:0] == '0 ||
      (txn_new.first && new_end[4:0] == '0);
  assign join_full = start_full || (new_end[4:0] == '0 &&
      (join_q.first || new_end[9:5] - join_q.addr[9:5] == 5'd16));
  assign join_dead = insn_dead_i[join_insn_q] || slot_flushed(flush_i, join_q.slot);

  // Fold closing run into join
  always_comb begin
    logic same;
    same = join_valid_q && !join_full_q && !join_dead && join_insn_q == head_entry.insn;
    head_join = head_live && head_seg && head_move && same && join_end_q == txn_new.addr;
    head_fold = head_live && head_seg && !head_move && same;
  end

  // The closing entry of a planned run goes out alone, as after a fault
  assign head_absorb = head_live && head_covered && !head_entry.last;

  assign join_leave = join_valid_q && !join_dead && out_free &&
      (join_full_q || (head_live && !head_join && !head_fold && !head_absorb));
  assign head_start = head_live && head_seg && head_move && !head_join &&
      (!join_valid_q || join_leave || join_dead);
  assign head_out_any = head_live && !head_join && !head_fold && !head_absorb &&
      !(head_seg && head_move) && (!join_valid_q || join_dead) && out_free;
  assign data_send = head_join || head_fold || head_start || head_out_any || head_absorb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q <= 1'b0;
      join_full_q <= 1'b0;
      join_insn_q <= '0;
      join_q <= '0;
      join_end_q <= '0;
    end else begin
      if (head_start || head_join) begin
        join_end_q <= new_end;
      end
      if (head_start) begin
        join_valid_q <= 1'b1;
        join_full_q <= start_full;
        join_insn_q <= head_entry.insn;
        join_q <= txn_new;
        if (head_planned) begin
          join_q.nbytes   <= plan_bytes;
          join_q.seg_last <= plan_last;
        end
      end else if (head_join) begin
        join_full_q <= join_full;
        join_q.nbytes <= join_q.nbytes + txn_new.nbytes;
        join_q.seg_last <= txn_new.seg_last;
        join_q.last <= txn_new.last;
      end else if (head_fold) begin
        join_full_q <= 1'b1;
        join_q.last <= 1'b1;
      end else if (join_leave || join_dead) begin
        join_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_valid_q <= 1'b0;
      cover_insn_q  <= '0;
      cover_slot_q  <= '0;
      cover_left_q  <= '0;
    end else if (head_start && head_planned) begin
      cover_valid_q <= plan_elems > VL_W'(1);
      cover_insn_q  <= head_entry.insn;
      cover_slot_q  <= head_insn.slot;
      cover_left_q  <= plan_elems - 1'b1;
    end else if (cover_dead) begin
      cover_valid_q <= 1'b0;
    end else if (head_absorb || (head_out_any && head_covered)) begin
      cover_valid_q <= cover_left_q != VL_W'(1);
      cover_left_q  <= cover_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_head_q <= '0;
    end else if (data_drop || data_send) begin
      tb_head_q <= tb_head_q + 1'b1;
    end
  end

  // Run to the data unit. The data unit takes runs through a registered ready,
  // so a run of a flushed slot is withdrawn here rather than taken in the flush
  // cycle.
  logic txn_flushed;

  assign txn_flushed = slot_flushed(flush_i, txn_q.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_valid_q <= 1'b0;
      txn_q <= '0;
    end else if (join_leave) begin
      txn_valid_q <= 1'b1;
      txn_q <= join_q;
    end else if (head_out_any) begin
      txn_valid_q <= 1'b1;
      txn_q <= txn_new;
    end else if (txn_ready_i || txn_flushed) begin
      txn_valid_q <= 1'b0;
    end
  end

  assign tb_head_o = tb_head_q;
  assign send_o = data_send;
  assign send_insn_o = head_entry.insn;
  assign close_o = join_leave ? join_q.last : head_out_any && txn_new.last;
  assign close_insn_o = join_leave ? join_insn_q : head_entry.insn;
  assign txn_valid_o = txn_valid_q;
  assign txn_o = txn_q;

  `MVU_ASSERT(TxnStable, txn_valid_o && !txn_ready_i && !txn_flushed |=> txn_valid_o && $stable
                         (txn_o), clk_i, rst_ni)
  `MVU_ASSERT(DeadNeverSends, txn_valid_o && $past(!txn_valid_o || txn_ready_i) |-> !slot_flushed(
                              $past(flush_i), txn_o.slot), clk_i, rst_ni)
  `MVU_ASSERT(HeadNotPastResolve, data_send || data_drop |-> tb_head_q != tb_res_i || res_go_i,
              clk_i, rst_ni)
  `MVU_ASSERT(SendResolvedRun, send_o |-> head_outcome inside {TB_MOVE, TB_END}, clk_i, rst_ni)
  `MVU_ASSERT(OneRunOut, !(join_leave && head_out_any), clk_i, rst_ni)
  `MVU_ASSERT(JoinedRunBounded, join_valid_q |-> join_q.nbytes <= TXN_BYTES_W'(512), clk_i, rst_ni)
  `MVU_ASSERT(CoveredAreMoves, head_live && head_covered |-> head_outcome == TB_MOVE, clk_i, rst_ni)
  `MVU_ASSERT(CoverBeforeNext, cover_valid_q && !cover_dead && head_live |-> head_covered, clk_i,
              rst_ni)
  `MVU_ASSERT(CoverEndsAtLast, head_live && head_covered && head_entry.last |-> cover_left_q == 1,
              clk_i, rst_ni)
  `MVU_ASSERT(
      PlannedRunInPage,
      head_start && head_planned |-> plan_elems != '0 && 13'(head_entry.vaddr[11:0]) + 13'(plan_bytes) <= 13'h1000,
      clk_i, rst_ni)

endmodule
