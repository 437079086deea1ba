// Translation pre-pass walker of the address unit. We step through the
// active elements of one instruction at a time, a page or a mask word per step,
// and ask the TLB once for every page touched. Each page run is allocated in
// the translation buffer and grows while later steps stay on its page.
`include "mvu_assert.svh"

module mvu_lsu_addr_walk
  import mvu_pkg::*;
#(
    parameter  int unsigned TB_DEPTH = 8,
    localparam int unsigned InsnPtrW = SLOT_W + 1,
    localparam int unsigned TbIdxW   = $clog2(TB_DEPTH)
) (
    input logic   clk_i,
    // The mask operand ready is gated with the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input flush_t flush_i,

    // Instruction table
    // Only some fields of table entries are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_insn_t                 insn_i      [NUM_SLOTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_SLOTS-1:0] insn_dead_i,
    input  logic      [NUM_SLOTS-1:0] insn_ended_i,
    input  logic      [ InsnPtrW-1:0] insn_tail_i,
    output logic      [ InsnPtrW-1:0] walk_ptr_o,

    // Translation buffer
    // Only the address and translation of the open record are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tb_entry_t              tb_i          [TB_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [TbIdxW-1:0] tb_tail_i,
    input  logic                   tb_has_room_i,
    output logic                   tb_alloc_o,
    output tb_entry_t              tb_new_o,
    output logic      [TbIdxW-1:0] rec_idx_o,
    output logic                   rec_close_o,
    output logic                   rec_last_o,
    output logic                   rec_extend_o,
    output logic      [  VL_W-1:0] rec_end_elem_o,

    // TLB requests
    input  logic     tlb_room_i,
    output logic     tlb_push_o,
    output logic     tlb_req_valid_o,
    input  logic     tlb_req_ready_i,
    output tlb_req_t tlb_req_o,

    // Mask words, which use the mask and tag of an operand only
    input  logic  px_opnd_valid_i,
    output logic  px_opnd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t px_opnd_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned InsnIdxW = SLOT_W;
  localparam int unsigned WordW = VL_W - 5;
  localparam int unsigned BoundW = HUGE_OFFSET_W + 1;
  localparam int unsigned SpanW = BoundW + 1;

  typedef logic [InsnIdxW-1:0] insn_idx_t;
  typedef logic [InsnPtrW-1:0] insn_ptr_t;
  typedef logic [TbIdxW-1:0] tb_idx_t;

  function automatic logic slot_flushed(input flush_t flush, input logic [SLOT_W-1:0] slot);
    return flush.valid && flush.slots[slot];
  endfunction

  function automatic logic [XLEN-1:0] scale(input logic [VL_W-1:0] count, input vsew_e eew);
    return XLEN'(count) << eew;
  endfunction

  // Walker
  insn_ptr_t walk_ptr_q;
  logic [VL_W-1:0] cur_elem_q;
  logic walk_started_q;
  logic rec_open_q;
  tb_idx_t rec_idx_q;
  logic has_rec_q;

  // TLB requests
  logic [TLB_ID_W-1:0] tlb_id_q;
  logic tlb_req_valid_q;
  tlb_req_t tlb_req_q;

  // Walker step
  insn_idx_t walk_idx;
  // Only some fields of table entries are used at each step
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_insn_t walk_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_active, walk_dead;
  logic [VL_W-1:0] cur_elem;
  logic [XLEN-1:0] elem_addr;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tb_entry_t rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rec_huge_here;
  logic [BoundW-1:0] bound_bytes;
  logic [SpanW-1:0] page_end;
  logic [SpanW-1:0] word_end;
  logic [VL_W-1:0] step_end;
  logic [VL_W-1:0] step_len;
  logic need_word, word_ready, word_stale;
  logic [MASK_STEP_W-1:0] step_bits, range_bits;
  logic [5:0] first_offset;
  logic no_active;
  logic [VL_W-1:0] first_active;
  logic [XLEN-1:0] first_addr;
  logic misaligned;
  logic same_4k, same_2m, in_rec, must_wait;
  logic finishing;
  logic tlb_slot_free;

  assign walk_idx = walk_ptr_q[InsnIdxW-1:0];
  assign walk_insn = insn_i[walk_idx];
  assign walk_active = walk_ptr_q != insn_tail_i;
  assign walk_dead = insn_dead_i[walk_idx] || insn_ended_i[walk_idx] || slot_flushed(
      flush_i, walk_insn.slot
  );
  assign cur_elem = walk_started_q ? cur_elem_q : walk_insn.vstart;
  assign elem_addr = walk_insn.base + scale(cur_elem, walk_insn.eew);
  assign rec = tb_i[rec_idx_q];
  assign rec_huge_here = rec_open_q && rec.translated && rec.huge_page &&
      elem_addr[XLEN-1:HUGE_OFFSET_W] == rec.vaddr[XLEN-1:HUGE_OFFSET_W];

  // Elements up to the next page boundary, a 2 MiB one inside a known huge page
  always_comb begin
    if (rec_huge_here) begin
      bound_bytes = (BoundW'(1) << HUGE_OFFSET_W) - BoundW'(elem_addr[HUGE_OFFSET_W-1:0]);
    end else begin
      bound_bytes = (BoundW'(1) << PAGE_OFFSET_W) - BoundW'(elem_addr[PAGE_OFFSET_W-1:0]);
    end
    page_end = SpanW'(cur_elem) + SpanW'(bound_bytes >> walk_insn.eew);
    word_end = SpanW'({cur_elem[VL_W-1:5] + 1'b1, 5'b0});
    step_end = walk_insn.vl;
    if (page_end < SpanW'(step_end)) begin
      step_end = VL_W'(page_end);
    end
    if (walk_insn.masked && word_end < SpanW'(step_end)) begin
      step_end = VL_W'(word_end);
    end
  end

  assign step_len = step_end - cur_elem;

  // Mask word of the step, tagged {instruction tag, word}
  assign need_word = walk_active && !walk_dead && walk_insn.masked && cur_elem < walk_insn.vl;
  assign word_stale = need_word && px_opnd_valid_i &&
      px_opnd_i.ctx[CTX_W-1-:LSU_TAG_W] != walk_insn.tag;
  assign word_ready = need_word && px_opnd_valid_i && !word_stale;

  always_comb begin
    range_bits = (step_len >= VL_W'(MASK_STEP_W)) ? '1 :
        ((MASK_STEP_W'(1) << step_len[5:0]) - 1'b1);
    step_bits = walk_insn.masked ? ((px_opnd_i.mask >> cur_elem[4:0]) & range_bits) : range_bits;
  end

  always_comb begin
    first_offset = '0;
    for (int bit_index = MASK_STEP_W - 1; bit_index >= 0; bit_index--) begin
      if (step_bits[bit_index]) begin
        first_offset = 6'(bit_index);
      end
    end
  end

  assign no_active = step_bits == '0 || step_len == '0;
  assign first_active = cur_elem + VL_W'(first_offset);
  assign first_addr = elem_addr + (XLEN'(first_offset) << walk_insn.eew);
  assign misaligned = (first_addr[2:0] & 3'((4'(1) << walk_insn.eew) - 1'b1)) != '0;
  assign same_4k = rec_open_q && first_addr[XLEN-1:PAGE_OFFSET_W] ==
      rec.vaddr[XLEN-1:PAGE_OFFSET_W];
  assign same_2m = rec_open_q && first_addr[XLEN-1:HUGE_OFFSET_W] ==
      rec.vaddr[XLEN-1:HUGE_OFFSET_W];
  assign in_rec = same_4k || (same_2m && rec.translated && rec.huge_page);
  assign must_wait = same_2m && !same_4k && !rec.translated;
  assign finishing = step_end == walk_insn.vl;
  assign tlb_slot_free = (!tlb_req_valid_q || tlb_req_ready_i) && tlb_room_i;

  // Walker decisions
  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SKIP,
    WALK_STEP,
    WALK_EXTEND,
    WALK_PAGE,
    WALK_MISALIGN,
    WALK_EMPTY
  } walk_action_e;

  walk_action_e walk_action;
  logic walk_next_insn;
  logic word_pop;

  always_comb begin
    walk_action = WALK_IDLE;
    walk_next_insn = 1'b0;
    word_pop = 1'b0;
    if (walk_active) begin
      if (walk_dead) begin
        walk_action = WALK_SKIP;
        walk_next_insn = 1'b1;
      end else if (cur_elem >= walk_insn.vl) begin
        // Nothing active at all; close the instruction with an empty run
        if (has_rec_q) begin
          walk_action = WALK_SKIP;
          walk_next_insn = 1'b1;
        end else if (tb_has_room_i) begin
          walk_action = WALK_EMPTY;
          walk_next_insn = 1'b1;
        end
      end else if (!walk_insn.masked || word_ready) begin
        if (no_active) begin
          if (!finishing || has_rec_q) begin
            walk_action = WALK_STEP;
            walk_next_insn = finishing;
          end else if (tb_has_room_i) begin
            walk_action = WALK_EMPTY;
            walk_next_insn = 1'b1;
          end
        end else if (misaligned) begin
          if (tb_has_room_i) begin
            walk_action = WALK_MISALIGN;
            walk_next_insn = 1'b1;
          end
        end else if (in_rec) begin
          walk_action = WALK_EXTEND;
          walk_next_insn = finishing;
        end else if (!must_wait && tb_has_room_i && tlb_slot_free) begin
          walk_action = WALK_PAGE;
          walk_next_insn = finishing;
        end
        word_pop = walk_insn.masked && walk_action != WALK_IDLE &&
            (walk_next_insn || SpanW'(step_end) == word_end);
      end
    end
  end

  logic tb_alloc;
  tb_entry_t tb_new;

  assign tb_alloc = walk_action inside {WALK_PAGE, WALK_MISALIGN, WALK_EMPTY};

  always_comb begin
    tb_new = '0;
    tb_new.insn = walk_idx;
    tb_new.vaddr = first_addr;
    tb_new.first_elem = first_active;
    tb_new.end_elem = step_end;
    tb_new.outcome = TB_PENDING;
    unique case (walk_action)
      WALK_MISALIGN: begin
        tb_new.kind   = TB_MISALIGN;
        tb_new.closed = 1'b1;
        tb_new.last   = 1'b1;
      end
      WALK_EMPTY: begin
        tb_new.kind   = TB_EMPTY;
        tb_new.closed = 1'b1;
        tb_new.last   = 1'b1;
      end
      default: begin
        tb_new.kind   = TB_PAGE;
        tb_new.closed = finishing;
        tb_new.last   = finishing;
      end
    endcase
  end

  logic rec_close;

  assign rec_close = rec_open_q && (walk_action inside {WALK_PAGE, WALK_MISALIGN, WALK_SKIP} ||
      (walk_action inside {WALK_STEP, WALK_EXTEND} && walk_next_insn));

  // Walker state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ptr_q <= '0;
      walk_started_q <= 1'b0;
      cur_elem_q <= '0;
      rec_open_q <= 1'b0;
      rec_idx_q <= '0;
      has_rec_q <= 1'b0;
    end else begin
      if (walk_action inside {WALK_STEP, WALK_EXTEND, WALK_PAGE}) begin
        walk_started_q <= 1'b1;
        cur_elem_q <= step_end;
      end
      if (walk_action == WALK_PAGE) begin
        rec_open_q <= 1'b1;
        rec_idx_q  <= tb_tail_i;
        has_rec_q  <= 1'b1;
      end
      if (walk_next_insn) begin
        walk_ptr_q <= walk_ptr_q + 1'b1;
        walk_started_q <= 1'b0;
        rec_open_q <= 1'b0;
        has_rec_q <= 1'b0;
      end
    end
  end

  // TLB requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlb_req_valid_q <= 1'b0;
      tlb_req_q <= '0;
      tlb_id_q <= '0;
    end else begin
      if (walk_action == WALK_PAGE) begin
        tlb_req_valid_q <= 1'b1;
        tlb_req_q.id <= tlb_id_q;
        tlb_req_q.vpn <= first_addr[XLEN-1:PAGE_OFFSET_W];
        tlb_req_q.store <= walk_insn.store;
        tlb_id_q <= tlb_id_q + 1'b1;
      end else if (tlb_req_ready_i) begin
        tlb_req_valid_q <= 1'b0;
      end
    end
  end

  assign walk_ptr_o = walk_ptr_q;
  assign tb_alloc_o = tb_alloc;
  assign tb_new_o = tb_new;
  assign rec_idx_o = rec_idx_q;
  assign rec_close_o = rec_close;
  assign rec_last_o = walk_action inside {WALK_STEP, WALK_EXTEND, WALK_SKIP} && !walk_dead;
  assign rec_extend_o = walk_action == WALK_EXTEND;
  assign rec_end_elem_o = step_end;
  assign tlb_push_o = walk_action == WALK_PAGE;
  assign tlb_req_valid_o = tlb_req_valid_q;
  assign tlb_req_o = tlb_req_q;
  assign px_opnd_ready_o = rst_ni && (word_stale || word_pop);

  `MVU_ASSERT_STABLE(TlbReqStable, tlb_req_valid_o, tlb_req_ready_i, tlb_req_o, clk_i, rst_ni)
  `MVU_ASSERT(TlbReqHasRoom, tlb_push_o |-> tlb_room_i && (!tlb_req_valid_q || tlb_req_ready_i),
              clk_i, rst_ni)
  `MVU_ASSERT(TbNoOverflow, tb_alloc |-> tb_has_room_i, clk_i, rst_ni)
  `MVU_ASSERT(MaskWordInOrder, word_ready |-> px_opnd_i.ctx[WordW-1:0] == cur_elem[VL_W-1:5],
              clk_i, rst_ni)
  `MVU_ASSERT(MaskWordTaken, px_opnd_ready_o |-> px_opnd_valid_i, clk_i, rst_ni)
  `MVU_ASSERT(RecordOpenToExtend, rec_extend_o |-> rec_open_q, clk_i, rst_ni)

endmodule
