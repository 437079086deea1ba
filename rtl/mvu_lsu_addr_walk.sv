// Translation pre-pass walker of the address unit, in two stages. The step
// stage cuts the active elements of one instruction at a time into steps, a
// 4 KiB page or a mask word each for unit-stride accesses and one field
// element each otherwise. The decide stage places every step in the translation
// buffer, opening a page run and asking the TLB once per page, or growing the
// open run while steps stay on its page. A field element on the page of the one
// before gets an entry of its own that follows that page's translation.
`include "mvu_assert.svh"

module mvu_lsu_addr_walk
  import mvu_pkg::*;
#(
    parameter  int unsigned TB_DEPTH = 8,
    localparam int unsigned InsnPtrW = SLOT_W + 1,
    localparam int unsigned TbIdxW   = $clog2(TB_DEPTH)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Instruction table
    // Only some fields of table entries are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_insn_t                 insn_i      [NUM_SLOTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_SLOTS-1:0] insn_dead_i,
    input  logic      [NUM_SLOTS-1:0] insn_ended_i,
    input  logic      [     XLEN-1:0] insn_start_i[NUM_SLOTS],
    input  logic      [ InsnPtrW-1:0] insn_tail_i,
    output logic      [ InsnPtrW-1:0] walk_ptr_o,

    // Access kind of each instruction
    input logic  [NUM_SLOTS-1:0] insn_elem_i,
    input logic  [NUM_SLOTS-1:0] insn_indexed_i,
    input logic  [          2:0] insn_nf_i       [NUM_SLOTS],
    input vsew_e                 insn_index_eew_i[NUM_SLOTS],
    input logic  [     XLEN-1:0] insn_stride_i   [NUM_SLOTS],

    // Translation buffer
    // Only the translation of the open record is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tb_entry_t              tb_i          [TB_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [TbIdxW-1:0] tb_tail_i,
    input  logic                   tb_has_room_i,
    output logic                   tb_alloc_o,
    output tb_entry_t              tb_new_o,
    output logic                   tb_follow_o,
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

    // Mask words and index groups
    input  logic  px_opnd_valid_i,
    output logic  px_opnd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t px_opnd_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned InsnIdxW = SLOT_W;
  localparam int unsigned WordW = CTX_W - LSU_TAG_W;
  localparam int unsigned SpanW = PAGE_OFFSET_W + 2;
  localparam int unsigned OffsetW = PAGE_OFFSET_W;
  localparam int unsigned HugeVpnW = VPN_W - (HUGE_OFFSET_W - PAGE_OFFSET_W);
  localparam int unsigned WordDepth = 2;

  typedef logic [InsnIdxW-1:0] insn_idx_t;
  typedef logic [InsnPtrW-1:0] insn_ptr_t;
  typedef logic [TbIdxW-1:0] tb_idx_t;

  typedef struct packed {
    logic [LSU_TAG_W-1:0]   tag;
    logic [WordW-1:0]       word;
    logic [MASK_STEP_W-1:0] mask;
    logic [GROUP_W-1:0]     index;
  } word_t;

  // One step of one instruction
  typedef struct packed {
    insn_idx_t              insn;
    logic [SLOT_W-1:0]      slot;
    logic                   elem;
    logic                   store;
    vsew_e                  eew;
    logic                   dead;
    logic                   last;
    logic                   no_active;
    logic                   misaligned;
    logic [VPN_W-1:0]       page;
    logic [OffsetW-1:0]     offset;
    logic [VL_W-1:0]        first;
    logic [VL_W-1:0]        step_end;
    logic [MASK_STEP_W-1:0] bits;
  } step_t;

  function automatic logic slot_flushed(input flush_t flush, input logic [SLOT_W-1:0] slot);
    return flush.valid && flush.slots[slot];
  endfunction

  // Mask word queue. The operand ready is the queue's room registered a cycle
  // ahead, so it leaves the unit from a register.
  logic word_push_ready, word_valid, word_pop, word_push;
  logic word_ready_q;
  logic [1:0] word_count, word_count_d;
  word_t word_head;

  assign word_push = px_opnd_valid_i && word_ready_q;
  assign word_count_d = word_count + 2'(word_push) - 2'(word_valid && word_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_ready_q <= 1'b0;
    end else begin
      word_ready_q <= word_count_d != 2'(WordDepth);
    end
  end

  mvu_fifo #(
      .DEPTH (WordDepth),
      .data_t(word_t)
  ) u_word_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(word_push),
      .push_ready_o(word_push_ready),
      .push_data_i({
        px_opnd_i.ctx[CTX_W-1-:LSU_TAG_W], px_opnd_i.ctx[WordW-1:0], px_opnd_i.mask, px_opnd_i.a
      }),
      .pop_valid_o(word_valid),
      .pop_ready_i(word_pop),
      .pop_data_o(word_head),
      .count_o(word_count)
  );

  assign px_opnd_ready_o = word_ready_q;

  // Step stage state
  insn_ptr_t step_ptr_q;
  logic started_q;
  logic [VL_W-1:0] cur_elem_q;
  logic [VPN_W-1:0] page_q;
  logic [OffsetW-1:0] offset_q;

  // Decide stage state
  logic step_valid_q;
  step_t step_q;
  insn_ptr_t walk_ptr_q;
  logic rec_open_q;
  tb_idx_t rec_idx_q;
  logic [VPN_W-1:0] rec_page_q;
  logic has_rec_q;
  logic [TLB_ID_W-1:0] tlb_id_q;
  logic tlb_req_valid_q;
  tlb_req_t tlb_req_q;

  // Instruction of the step stage
  insn_idx_t step_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_insn_t step_insn;
  logic [XLEN-1:0] start_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic step_active, step_insn_dead, step_empty, step_misaligned, step_elem;
  logic [VL_W-1:0] cur_elem;
  logic [VPN_W-1:0] cur_page;
  logic [OffsetW-1:0] cur_offset;

  // Copy of the step instruction. We read the table into flops to keep the
  // table mux off the element address path, so a new entry reaches the step
  // stage one cycle later.
  lsu_insn_t copy_insn_q;
  logic [XLEN-1:0] copy_start_q, copy_stride_q;
  logic copy_valid_q, copy_elem_q, copy_indexed_q;
  logic [2:0] copy_nf_q;
  vsew_e copy_index_eew_q;
  insn_idx_t next_idx;
  logic step_next;

  assign step_idx = step_ptr_q[InsnIdxW-1:0];
  assign next_idx = step_idx + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
    end else if (step_next) begin
      copy_valid_q <= insn_ptr_t'(step_ptr_q + 1'b1) != insn_tail_i;
    end else begin
      copy_valid_q <= step_ptr_q != insn_tail_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_next) begin
      copy_insn_q <= insn_i[next_idx];
      copy_start_q <= insn_start_i[next_idx];
      copy_stride_q <= insn_stride_i[next_idx];
      copy_elem_q <= insn_elem_i[next_idx];
      copy_indexed_q <= insn_indexed_i[next_idx];
      copy_nf_q <= insn_nf_i[next_idx];
      copy_index_eew_q <= insn_index_eew_i[next_idx];
    end else begin
      copy_insn_q <= insn_i[step_idx];
      copy_start_q <= insn_start_i[step_idx];
      copy_stride_q <= insn_stride_i[step_idx];
      copy_elem_q <= insn_elem_i[step_idx];
      copy_indexed_q <= insn_indexed_i[step_idx];
      copy_nf_q <= insn_nf_i[step_idx];
      copy_index_eew_q <= insn_index_eew_i[step_idx];
    end
  end

  assign step_insn = copy_insn_q;
  assign start_addr = copy_start_q;
  assign step_active = copy_valid_q;
  assign step_elem = copy_elem_q;
  assign step_insn_dead = insn_dead_i[step_idx] || insn_ended_i[step_idx] || slot_flushed(
      flush_i, step_insn.slot
  );
  assign cur_elem = started_q ? cur_elem_q : step_insn.vstart;
  assign cur_page = started_q ? page_q : start_addr[XLEN-1:PAGE_OFFSET_W];
  assign cur_offset = started_q ? offset_q : start_addr[PAGE_OFFSET_W-1:0];
  assign step_empty = cur_elem >= step_insn.vl;
  assign step_misaligned = (step_insn.base[2:0] & 3'((4'(1) << step_insn.eew) - 1'b1)) != '0;

  // Step bounds
  logic [OffsetW-1:0] offset_left;
  logic [SpanW-1:0] page_end, word_end;
  logic [VL_W-1:0] step_end, step_len;
  logic [OffsetW:0] offset_sum;
  logic [MASK_STEP_W-1:0] range_bits, step_bits;
  logic need_word, word_stale, word_ready, step_last;
  step_t step_new;
  logic emit, abandon, step_take;

  // An element that straddles the page end counts to this page because it is
  // misaligned and traps before anything is translated.
  always_comb begin
    offset_left = ~cur_offset;
    page_end = SpanW'(cur_elem) + SpanW'(offset_left >> step_insn.eew) + 1'b1;
    word_end = SpanW'({cur_elem[VL_W-1:5] + 1'b1, 5'b0});
    step_end = step_insn.vl;
    if (page_end < SpanW'(step_insn.vl)) begin
      step_end = VL_W'(page_end);
    end
    if (step_insn.masked && word_end < SpanW'(step_end)) begin
      step_end = VL_W'(word_end);
    end
  end

  assign step_len   = step_end - cur_elem;
  assign offset_sum = (OffsetW + 1)'(cur_offset) + ((OffsetW + 1)'(step_len) << step_insn.eew);
  // Field elements
  logic elem_live, elem_restart, elem_valid, elem_active, elem_last, elem_pop;
  logic elem_misaligned;
  logic [VL_W-1:0] elem_pos;
  logic [XLEN-1:0] elem_vaddr;

  assign elem_live = step_active && step_elem && !step_insn_dead && !step_empty;
  assign elem_restart = abandon || (emit && step_last);

  mvu_lsu_addr_elem u_elem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (elem_live),
      .restart_i    (elem_restart),
      .tag_i        (step_insn.tag),
      .masked_i     (step_insn.masked),
      .indexed_i    (copy_indexed_q),
      .eew_i        (step_insn.eew),
      .index_eew_i  (copy_index_eew_q),
      .nf_i         (copy_nf_q),
      .base_i       (step_insn.base),
      .stride_i     (copy_stride_q),
      .vstart_i     (step_insn.vstart),
      .vl_i         (step_insn.vl),
      .chunk_valid_i(word_valid),
      .chunk_tag_i  (word_head.tag),
      .chunk_num_i  (word_head.word),
      .chunk_mask_i (word_head.mask),
      .chunk_index_i(word_head.index),
      .chunk_pop_o  (elem_pop),
      .valid_o      (elem_valid),
      .take_i       (emit),
      .pos_o        (elem_pos),
      .vaddr_o      (elem_vaddr),
      .active_o     (elem_active),
      .last_o       (elem_last)
  );

  assign elem_misaligned = (elem_vaddr[2:0] & 3'((4'(1) << step_insn.eew) - 1'b1)) != '0;

  assign step_last = step_insn_dead || step_empty ||
      (step_elem ? elem_last : step_end == step_insn.vl);

  // Step mask word {tag, word}
  assign need_word = step_active && !step_elem && !step_insn_dead && !step_empty &&
      step_insn.masked;
  assign word_stale = need_word && word_valid && word_head.tag != step_insn.tag;
  assign word_ready = need_word && word_valid && !word_stale;

  always_comb begin
    range_bits = (step_len >= VL_W'(MASK_STEP_W)) ? '1 :
        ((MASK_STEP_W'(1) << step_len[5:0]) - 1'b1);
    step_bits = step_insn.masked ? ((word_head.mask >> cur_elem[4:0]) & range_bits) :
        MASK_STEP_W'(1);
  end

  always_comb begin
    step_new = '0;
    step_new.insn = step_idx;
    step_new.slot = step_insn.slot;
    step_new.elem = step_elem;
    step_new.store = step_insn.store;
    step_new.eew = step_insn.eew;
    step_new.dead = step_insn_dead;
    step_new.last = step_last;
    step_new.no_active = step_empty || step_bits == '0;
    step_new.misaligned = step_misaligned;
    step_new.page = cur_page;
    step_new.offset = cur_offset;
    step_new.first = cur_elem;
    step_new.step_end = step_end;
    step_new.bits = step_bits;
    if (step_elem) begin
      step_new.no_active = step_empty || !elem_active;
      step_new.misaligned = elem_misaligned;
      step_new.page = elem_vaddr[XLEN-1:PAGE_OFFSET_W];
      step_new.offset = elem_vaddr[PAGE_OFFSET_W-1:0];
      step_new.first = elem_pos;
      step_new.step_end = elem_pos + 1'b1;
      step_new.bits = MASK_STEP_W'(elem_active);
    end
  end

  assign step_next = abandon || (emit && step_last);
  assign emit = step_active && !abandon && step_take &&
      (step_insn_dead || step_empty || (step_elem ? elem_valid : (!step_insn.masked || word_ready)));

  // Words of an instruction that ended early can still arrive after the walk
  // has moved on, so a word older than the step instruction is dropped.
  logic [LSU_TAG_W-1:0] word_age;
  logic word_old;

  assign word_age = step_insn.tag - word_head.tag;
  assign word_old = word_valid && (step_active ? word_age != '0 && !word_age[LSU_TAG_W-1] :
      step_ptr_q == insn_tail_i);
  assign word_pop = word_old || (step_elem ? elem_pop : (word_stale ||
      (emit && word_ready && (step_last || SpanW'(step_end) == word_end))));

  // Step stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_ptr_q <= '0;
      started_q <= 1'b0;
      cur_elem_q <= '0;
      page_q <= '0;
      offset_q <= '0;
    end else begin
      if (step_next) begin
        step_ptr_q <= step_ptr_q + 1'b1;
        started_q  <= 1'b0;
      end else if (emit && !step_elem) begin
        started_q <= 1'b1;
        cur_elem_q <= step_end;
        offset_q <= offset_sum[OffsetW-1:0];
        page_q <= offset_sum[OffsetW] ? cur_page + 1'b1 : cur_page;
      end
    end
  end

  // Decide stage
  logic step_dead;
  logic [4:0] first_offset;
  logic [VL_W-1:0] first_active;
  logic [OffsetW-1:0] first_offset_bytes;
  logic same_4k, same_2m, in_rec, must_wait;
  logic rec_translated, rec_huge;
  logic tlb_slot_free;

  assign step_dead = step_q.dead || insn_dead_i[step_q.insn] || insn_ended_i[step_q.insn] ||
      slot_flushed(
      flush_i, step_q.slot
  );

  always_comb begin
    first_offset = '0;
    for (int bit_index = MASK_STEP_W - 1; bit_index >= 0; bit_index--) begin
      if (step_q.bits[bit_index]) begin
        first_offset = 5'(bit_index);
      end
    end
  end

  assign first_active = step_q.first + VL_W'(first_offset);
  assign first_offset_bytes = step_q.offset + (OffsetW'(first_offset) << step_q.eew);
  assign rec_translated = tb_i[rec_idx_q].translated;
  assign rec_huge = tb_i[rec_idx_q].huge_page;
  assign same_4k = rec_open_q && step_q.page == rec_page_q;
  assign same_2m = rec_open_q && step_q.page[VPN_W-1-:HugeVpnW] == rec_page_q[VPN_W-1-:HugeVpnW];

  // Field elements follow a 4 KiB page only because the entry that asked may
  // have left the buffer by the time its translation would be read here.
  assign in_rec = same_4k || (!step_q.elem && same_2m && rec_translated && rec_huge);
  assign must_wait = !step_q.elem && same_2m && !same_4k && !rec_translated;
  assign tlb_slot_free = (!tlb_req_valid_q || tlb_req_ready_i) && tlb_room_i;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SKIP,
    WALK_STEP,
    WALK_EXTEND,
    WALK_FOLLOW,
    WALK_PAGE,
    WALK_MISALIGN,
    WALK_EMPTY
  } walk_action_e;

  walk_action_e walk_action;
  logic walk_next_insn;

  always_comb begin
    walk_action = WALK_IDLE;
    walk_next_insn = 1'b0;
    if (step_valid_q) begin
      if (step_dead) begin
        walk_action = WALK_SKIP;
        walk_next_insn = 1'b1;
      end else if (step_q.no_active) begin
        // No active elements, empty run
        if (!step_q.last || has_rec_q) begin
          walk_action = WALK_STEP;
          walk_next_insn = step_q.last;
        end else if (tb_has_room_i) begin
          walk_action = WALK_EMPTY;
          walk_next_insn = 1'b1;
        end
      end else if (step_q.misaligned) begin
        if (tb_has_room_i) begin
          walk_action = WALK_MISALIGN;
          walk_next_insn = 1'b1;
        end
      end else if (in_rec && !step_q.elem) begin
        walk_action = WALK_EXTEND;
        walk_next_insn = step_q.last;
      end else if (in_rec) begin
        if (tb_has_room_i) begin
          walk_action = WALK_FOLLOW;
          walk_next_insn = step_q.last;
        end
      end else if (!must_wait && tb_has_room_i && tlb_slot_free) begin
        walk_action = WALK_PAGE;
        walk_next_insn = step_q.last;
      end
    end
  end

  // Early end drops the rest
  assign abandon   = walk_next_insn && !step_q.last;
  assign step_take = !step_valid_q || walk_action != WALK_IDLE;

  logic tb_alloc;
  tb_entry_t tb_new;

  assign tb_alloc = walk_action inside {WALK_PAGE, WALK_FOLLOW, WALK_MISALIGN, WALK_EMPTY};

  always_comb begin
    tb_new = '0;
    tb_new.insn = step_q.insn;
    tb_new.vaddr = {step_q.page, first_offset_bytes};
    tb_new.first_elem = first_active;
    tb_new.end_elem = step_q.step_end;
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
        tb_new.closed = step_q.last;
        tb_new.last   = step_q.last;
      end
    endcase
  end

  logic rec_close;

  assign rec_close = rec_open_q &&
      (walk_action inside {WALK_PAGE, WALK_FOLLOW, WALK_MISALIGN, WALK_SKIP} ||
      (walk_action inside {WALK_STEP, WALK_EXTEND} && walk_next_insn));

  // Decide stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_q <= '0;
      walk_ptr_q <= '0;
      rec_open_q <= 1'b0;
      rec_idx_q <= '0;
      rec_page_q <= '0;
      has_rec_q <= 1'b0;
    end else begin
      if (emit) begin
        step_valid_q <= 1'b1;
        step_q <= step_new;
      end else if (step_take) begin
        step_valid_q <= 1'b0;
      end

      if (walk_action == WALK_PAGE) begin
        rec_open_q <= 1'b1;
        rec_idx_q  <= tb_tail_i;
        rec_page_q <= step_q.page;
        has_rec_q  <= 1'b1;
      end
      if (walk_action == WALK_FOLLOW) begin
        rec_idx_q <= tb_tail_i;
      end
      if (walk_next_insn) begin
        walk_ptr_q <= walk_ptr_q + 1'b1;
        rec_open_q <= 1'b0;
        has_rec_q  <= 1'b0;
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
        tlb_req_q.vpn <= step_q.page;
        tlb_req_q.store <= step_q.store;
        tlb_id_q <= tlb_id_q + 1'b1;
      end else if (tlb_req_ready_i) begin
        tlb_req_valid_q <= 1'b0;
      end
    end
  end

  assign walk_ptr_o = walk_ptr_q;
  assign tb_alloc_o = tb_alloc;
  assign tb_new_o = tb_new;
  assign tb_follow_o = walk_action == WALK_FOLLOW;
  assign rec_idx_o = rec_idx_q;
  assign rec_close_o = rec_close;
  assign rec_last_o = walk_action inside {WALK_STEP, WALK_EXTEND, WALK_SKIP} && !step_dead;
  assign rec_extend_o = walk_action == WALK_EXTEND;
  assign rec_end_elem_o = step_q.step_end;
  assign tlb_push_o = walk_action == WALK_PAGE;
  assign tlb_req_valid_o = tlb_req_valid_q;
  assign tlb_req_o = tlb_req_q;

  `MVU_ASSERT_STABLE(TlbReqStable, tlb_req_valid_o, tlb_req_ready_i, tlb_req_o, clk_i, rst_ni)
  `MVU_ASSERT(TlbReqHasRoom, tlb_push_o |-> tlb_room_i && (!tlb_req_valid_q || tlb_req_ready_i),
              clk_i, rst_ni)
  `MVU_ASSERT(TbNoOverflow, tb_alloc |-> tb_has_room_i, clk_i, rst_ni)
  `MVU_ASSERT(MaskWordInOrder, word_ready |-> word_head.word == WordW'(cur_elem[VL_W-1:5]), clk_i,
              rst_ni)
  `MVU_ASSERT(RecordOpenToExtend, rec_extend_o |-> rec_open_q, clk_i, rst_ni)
  `MVU_ASSERT(FollowSamePage, tb_follow_o |-> rec_open_q && step_q.elem && same_4k, clk_i, rst_ni)
  `MVU_ASSERT(StepInsideInsn,
              emit && !step_elem |-> step_end > cur_elem || step_insn_dead || step_empty, clk_i,
              rst_ni)
  `MVU_ASSERT(
      StepEndsAtPage,
      emit && !step_elem && !step_insn_dead && !step_empty && offset_sum[OffsetW] |-> SpanW'(step_end) == page_end,
      clk_i, rst_ni)
  `MVU_ASSERT(WordReadyIsRoom, word_ready_q |-> word_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(WordQueueBound, word_count <= 2'(WordDepth), clk_i, rst_ni)
  `MVU_ASSERT(WalkBehindStep, insn_ptr_t'(step_ptr_q - walk_ptr_q) <= insn_ptr_t'(1), clk_i, rst_ni)

endmodule
