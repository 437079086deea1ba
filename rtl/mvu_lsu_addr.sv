// Address unit of the load-store path. Memory instructions are taken in
// program order and first run a translation pre-pass: a walker steps through
// the active elements, asks the TLB once per page touched and checks element
// alignment, and every page run is kept in the translation buffer. Runs
// resolve in order into pre-pass results, and resolved runs become physical
// byte runs for mvu_lsu_data, so the data phase never asks the TLB again.
`include "mvu_assert.svh"

module mvu_lsu_addr
  import mvu_pkg::*;
#(
    parameter int unsigned TB_DEPTH = 8
) (
    input logic clk_i,
    // Ready outputs are gated with the reset, so nothing is taken while in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch and flush
    input  logic   disp_valid_i,
    output logic   disp_ready_o,
    input  disp_t  disp_i,
    input  flush_t flush_i,
    output logic   kill_busy_o,
    output logic   idle_o,

    // Translation port
    output logic     tlb_req_valid_o,
    input  logic     tlb_req_ready_i,
    output tlb_req_t tlb_req_o,
    input  logic     tlb_rsp_valid_i,
    input  tlb_rsp_t tlb_rsp_i,

    // Pre-pass result
    output logic     prepass_valid_o,
    output prepass_t prepass_o,

    // Pre-pass mask reads, which use the mask and tag of an operand only
    output logic    px_rq_valid_o,
    input  logic    px_rq_ready_i,
    output op_req_t px_rq_o,
    input  logic    px_opnd_valid_i,
    output logic    px_opnd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t   px_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Data-phase index and mask reads
    output logic    dx_rq_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only indexed accesses read operands in the data phase, and decode still
    // rejects them, so this requester stays idle
    input  logic    dx_rq_ready_i,
    output op_req_t dx_rq_o,
    input  logic    dx_opnd_valid_i,
    output logic    dx_opnd_ready_o,
    input  opnd_t   dx_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Physical runs to the data unit
    output logic     txn_valid_o,
    input  logic     txn_ready_i,
    output mem_txn_t txn_o
);

  localparam int unsigned InsnDepth = NUM_SLOTS;
  localparam int unsigned InsnIdxW = SLOT_W;
  localparam int unsigned InsnPtrW = InsnIdxW + 1;
  localparam int unsigned TbIdxW = $clog2(TB_DEPTH);
  localparam int unsigned TbPtrW = TbIdxW + 1;
  localparam int unsigned TlbCountW = $clog2(TLB_MAX_OUTSTANDING + 1);
  localparam int unsigned WordW = VL_W - 5;
  localparam int unsigned BoundW = HUGE_OFFSET_W + 1;
  localparam int unsigned SpanW = BoundW + 1;

  typedef logic [InsnIdxW-1:0] insn_idx_t;
  typedef logic [InsnPtrW-1:0] insn_ptr_t;
  typedef logic [TbIdxW-1:0] tb_idx_t;
  typedef logic [TbPtrW-1:0] tb_ptr_t;

  function automatic logic slot_flushed(input flush_t flush, input logic [SLOT_W-1:0] slot);
    return flush.valid && flush.slots[slot];
  endfunction

  function automatic logic [XLEN-1:0] scale(input logic [VL_W-1:0] count, input vsew_e eew);
    return XLEN'(count) << eew;
  endfunction

  // Instruction table, a ring in program order
  lsu_insn_t insn_q[InsnDepth];
  logic [InsnDepth-1:0] insn_valid_q;
  logic [InsnDepth-1:0] insn_dead_q;
  logic [InsnDepth-1:0] insn_ended_q;
  logic [InsnDepth-1:0] insn_sent_q;
  logic [InsnDepth-1:0] insn_closed_q;
  insn_ptr_t insn_head_q, insn_tail_q, walk_ptr_q, mask_ptr_q;
  logic [LSU_TAG_W-1:0] tag_q;

  // Translation buffer
  tb_entry_t tb_q[TB_DEPTH];
  tb_ptr_t tb_head_q, tb_res_q, tb_tail_q;

  // Walker
  logic [VL_W-1:0] cur_elem_q;
  logic walk_started_q;
  logic rec_open_q;
  tb_idx_t rec_idx_q;
  logic has_rec_q;

  // Mask prefetch
  logic [WordW-1:0] mask_word_q;
  logic mask_started_q;

  // TLB bookkeeping
  logic [TlbCountW-1:0] tlb_pend_q;
  logic [TLB_ID_W-1:0] tlb_id_q, rsp_id_q;
  logic tlb_req_valid_q;
  tlb_req_t tlb_req_q;

  // Output registers
  logic prepass_valid_q;
  prepass_t prepass_q;
  logic px_rq_valid_q;
  op_req_t px_rq_q;
  logic px_rq_flushed;
  logic txn_valid_q;
  mem_txn_t txn_q;

  insn_idx_t head_idx;
  logic insn_full, insn_empty;
  logic [TbPtrW-1:0] tb_count;
  logic tb_has_room;

  assign head_idx = insn_head_q[InsnIdxW-1:0];
  assign insn_full = (insn_tail_q - insn_head_q) == InsnPtrW'(InsnDepth);
  assign insn_empty = insn_tail_q == insn_head_q;
  assign tb_count = tb_tail_q - tb_head_q;
  assign tb_has_room = tb_count < TbPtrW'(TB_DEPTH);

  // Dispatch
  logic fault_now;
  logic accept;
  lsu_insn_t new_insn;

  assign disp_ready_o = rst_ni && !insn_full && !flush_i.valid && !fault_now &&
      !(prepass_valid_q && prepass_q.kind == PP_FAULT);
  assign accept = disp_valid_i && disp_ready_o;

  always_comb begin
    new_insn.slot = disp_i.slot;
    new_insn.tag = tag_q;
    new_insn.store = disp_i.uop.op == OP_W'(LSU_STORE);
    new_insn.masked = !disp_i.uop.vm;
    new_insn.ff = disp_i.uop.mem.umop == UMOP_FF && disp_i.uop.op == OP_W'(LSU_LOAD);
    new_insn.eew = disp_i.uop.mem.eew;
    new_insn.vreg = disp_i.uop.vd;
    new_insn.base = disp_i.uop.scalar;
    new_insn.vstart = VL_W'(disp_i.uop.vstart);
    new_insn.vl = disp_i.uop.vl;
  end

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
  assign walk_insn = insn_q[walk_idx];
  assign walk_active = walk_ptr_q != insn_tail_q;
  assign walk_dead = insn_dead_q[walk_idx] || insn_ended_q[walk_idx] || slot_flushed(
      flush_i, walk_insn.slot
  );
  assign cur_elem = walk_started_q ? cur_elem_q : walk_insn.vstart;
  assign elem_addr = walk_insn.base + scale(cur_elem, walk_insn.eew);
  assign rec = tb_q[rec_idx_q];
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
  assign tlb_slot_free = (!tlb_req_valid_q || tlb_req_ready_i) &&
      tlb_pend_q < TlbCountW'(TLB_MAX_OUTSTANDING);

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
        end else if (tb_has_room) begin
          walk_action = WALK_EMPTY;
          walk_next_insn = 1'b1;
        end
      end else if (!walk_insn.masked || word_ready) begin
        if (no_active) begin
          if (!finishing || has_rec_q) begin
            walk_action = WALK_STEP;
            walk_next_insn = finishing;
          end else if (tb_has_room) begin
            walk_action = WALK_EMPTY;
            walk_next_insn = 1'b1;
          end
        end else if (misaligned) begin
          if (tb_has_room) begin
            walk_action = WALK_MISALIGN;
            walk_next_insn = 1'b1;
          end
        end else if (in_rec) begin
          walk_action = WALK_EXTEND;
          walk_next_insn = finishing;
        end else if (!must_wait && tb_has_room && tlb_slot_free) begin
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

  // Translation responses, matched in request order
  tb_idx_t rsp_idx;
  logic [TlbCountW-1:0] rsp_count;
  logic rsp_fifo_valid;
  logic rsp_fifo_ready;

  mvu_fifo #(
      .DEPTH (TLB_MAX_OUTSTANDING),
      .data_t(tb_idx_t)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(walk_action == WALK_PAGE),
      .push_ready_o(rsp_fifo_ready),
      .push_data_i (tb_tail_q[TbIdxW-1:0]),
      .pop_valid_o (rsp_fifo_valid),
      .pop_ready_i (tlb_rsp_valid_i),
      .pop_data_o  (rsp_idx),
      .count_o     (rsp_count)
  );

  // Resolution, one run per cycle in order
  tb_idx_t   res_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tb_entry_t res_entry;
  lsu_insn_t res_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic res_go, res_dead, res_fault;
  logic res_rsp_now, res_translated, res_page_fault, res_access_fault;
  tb_outcome_e res_outcome;
  logic pp_valid;
  prepass_t pp;

  // A run resolves in the cycle its translation arrives
  assign res_idx = tb_res_q[TbIdxW-1:0];
  assign res_entry = tb_q[res_idx];
  assign res_insn = insn_q[res_entry.insn];
  assign res_rsp_now = tlb_rsp_valid_i && rsp_fifo_valid && rsp_idx == res_idx &&
      tb_res_q != tb_tail_q;
  assign res_translated = res_entry.translated || res_rsp_now;
  assign res_page_fault = res_rsp_now ? tlb_rsp_i.status == TLB_PAGE_FAULT : res_entry.page_fault;
  assign res_access_fault = res_rsp_now ? tlb_rsp_i.status == TLB_ACCESS_FAULT :
      res_entry.access_fault;
  assign res_go = tb_res_q != tb_tail_q && res_entry.closed &&
      (res_entry.kind != TB_PAGE || res_translated);
  assign res_dead = insn_dead_q[res_entry.insn] || insn_ended_q[res_entry.insn] || slot_flushed(
      flush_i, res_insn.slot
  );
  assign res_fault = res_entry.kind == TB_MISALIGN ||
      (res_entry.kind == TB_PAGE && (res_page_fault || res_access_fault));

  always_comb begin
    res_outcome = TB_PENDING;
    pp_valid = 1'b0;
    pp = '0;
    pp.slot = res_insn.slot;
    pp.kind = PP_CLEAR;
    pp.cause = CAUSE_LD_PAGE;
    pp.tval = res_entry.vaddr;
    pp.elem = ELEM_IDX_W'(res_entry.first_elem);
    if (res_go) begin
      if (res_dead) begin
        res_outcome = TB_DROP;
      end else if (res_fault) begin
        res_outcome = TB_END;
        pp_valid = 1'b1;
        if (res_insn.ff && res_entry.first_elem != '0) begin
          pp.kind = PP_TRIM;
        end else begin
          pp.kind = PP_FAULT;
        end
        if (res_entry.kind == TB_MISALIGN) begin
          pp.cause = res_insn.store ? CAUSE_ST_MISALIGN : CAUSE_LD_MISALIGN;
        end else if (res_page_fault) begin
          pp.cause = res_insn.store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        end else begin
          pp.cause = res_insn.store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
        end
      end else if (res_entry.kind == TB_EMPTY) begin
        res_outcome = TB_END;
        pp_valid = 1'b1;
      end else begin
        res_outcome = TB_MOVE;
        pp_valid = res_entry.last;
      end
    end
  end

  assign fault_now = pp_valid && pp.kind == PP_FAULT;

  // Younger instructions than a trapping one never move; the kill flushes them
  logic [InsnDepth-1:0] younger_than_fault;
  insn_ptr_t fault_distance;

  assign fault_distance = insn_ptr_t'(res_entry.insn - head_idx);

  always_comb begin
    for (int index = 0; index < InsnDepth; index++) begin
      younger_than_fault[index] = insn_valid_q[index] &&
          insn_ptr_t'(insn_idx_t'(index) - head_idx) > fault_distance;
    end
  end

  // Data-phase address engine
  tb_idx_t   head_tb_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tb_entry_t head_entry;
  lsu_insn_t head_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_go, data_drop, data_send, head_resolving;
  tb_outcome_e head_outcome;
  logic [PPN_W-1:0] head_ppn;
  logic head_huge;
  mem_txn_t txn_new;

  // The head run may be the one resolving in this cycle, with its translation
  // still on the response port
  assign head_tb_idx = tb_head_q[TbIdxW-1:0];
  assign head_entry = tb_q[head_tb_idx];
  assign head_insn = insn_q[head_entry.insn];
  assign head_resolving = tb_head_q == tb_res_q;
  assign head_outcome = head_resolving ? res_outcome : head_entry.outcome;
  assign head_ppn = head_resolving && res_rsp_now ? tlb_rsp_i.ppn : head_entry.ppn;
  assign head_huge = head_resolving && res_rsp_now ? tlb_rsp_i.huge : head_entry.huge_page;
  assign data_go = !head_resolving || res_go;
  assign data_drop = data_go && (head_outcome == TB_DROP ||
      insn_dead_q[head_entry.insn] || slot_flushed(
      flush_i, head_insn.slot
  ));
  assign data_send = data_go && !data_drop && (!txn_valid_q || txn_ready_i);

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
    txn_new.first = !insn_sent_q[head_entry.insn];
    if (head_outcome == TB_MOVE) begin
      txn_new.addr = phys;
      txn_new.nbytes =
          TXN_BYTES_W'(scale(head_entry.end_elem - head_entry.first_elem, head_insn.eew));
      txn_new.vrf_byte = VRF_BYTE_W'({head_insn.vreg, 6'b0}) +
          VRF_BYTE_W'(scale(head_entry.first_elem, head_insn.eew));
      txn_new.last = head_entry.last;
    end else begin
      txn_new.last = 1'b1;
    end
  end

  // Mask prefetch, one word of 32 elements per request
  insn_idx_t mask_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_insn_t mask_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mask_active, mask_skip, mask_issue;
  logic [WordW-1:0] mask_word, mask_last_word;

  assign mask_idx = mask_ptr_q[InsnIdxW-1:0];
  assign mask_insn = insn_q[mask_idx];
  assign mask_active = mask_ptr_q != insn_tail_q;
  assign mask_word = mask_started_q ? mask_word_q : mask_insn.vstart[VL_W-1:5];
  assign mask_last_word = WordW'((mask_insn.vl - 1'b1) >> 5);
  assign mask_skip = !mask_insn.masked || insn_dead_q[mask_idx] || insn_ended_q[mask_idx] ||
      slot_flushed(
      flush_i, mask_insn.slot
  ) || mask_insn.vstart >= mask_insn.vl || (walk_ptr_q - insn_head_q) > (mask_ptr_q - insn_head_q);
  assign mask_issue = mask_active && !mask_skip && (!px_rq_valid_q || px_rq_ready_i);

  // Instruction freeing, oldest first
  logic insn_free;

  assign insn_free = !insn_empty && walk_ptr_q != insn_head_q && mask_ptr_q != insn_head_q &&
      (insn_closed_q[head_idx] || insn_dead_q[head_idx]) &&
      (tb_head_q == tb_tail_q || tb_q[head_tb_idx].insn != head_idx);

  // Instruction table state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insn_valid_q <= '0;
      insn_dead_q <= '0;
      insn_ended_q <= '0;
      insn_sent_q <= '0;
      insn_closed_q <= '0;
      insn_head_q <= '0;
      insn_tail_q <= '0;
      tag_q <= '0;
    end else begin
      if (accept) begin
        insn_valid_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b1;
        insn_dead_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b0;
        insn_ended_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b0;
        insn_sent_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b0;
        insn_closed_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b0;
        insn_tail_q <= insn_tail_q + 1'b1;
        tag_q <= tag_q + 1'b1;
      end
      if (insn_free) begin
        insn_valid_q[head_idx] <= 1'b0;
        insn_head_q <= insn_head_q + 1'b1;
      end
      for (int index = 0; index < InsnDepth; index++) begin
        if (insn_valid_q[index] && slot_flushed(flush_i, insn_q[index].slot)) begin
          insn_dead_q[index] <= 1'b1;
        end
        if (fault_now && younger_than_fault[index]) begin
          insn_dead_q[index] <= 1'b1;
        end
      end
      if (res_go && res_outcome == TB_END) begin
        insn_ended_q[res_entry.insn] <= 1'b1;
      end
      if (data_send) begin
        insn_sent_q[head_entry.insn] <= 1'b1;
        if (txn_new.last) begin
          insn_closed_q[head_entry.insn] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      insn_q[insn_tail_q[InsnIdxW-1:0]] <= new_insn;
    end
  end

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
        rec_idx_q  <= tb_tail_q[TbIdxW-1:0];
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

  // Translation buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_head_q <= '0;
      tb_res_q  <= '0;
      tb_tail_q <= '0;
    end else begin
      if (tb_alloc) begin
        tb_tail_q <= tb_tail_q + 1'b1;
      end
      if (res_go) begin
        tb_res_q <= tb_res_q + 1'b1;
      end
      if (data_drop || data_send) begin
        tb_head_q <= tb_head_q + 1'b1;
      end
    end
  end

  logic rec_close;

  assign rec_close = rec_open_q && (walk_action inside {WALK_PAGE, WALK_MISALIGN, WALK_SKIP} ||
      (walk_action inside {WALK_STEP, WALK_EXTEND} && walk_next_insn));

  always_ff @(posedge clk_i) begin
    if (rec_close) begin
      tb_q[rec_idx_q].closed <= 1'b1;
      tb_q[rec_idx_q].last <= walk_action inside {WALK_STEP, WALK_EXTEND, WALK_SKIP} && !walk_dead;
    end
    if (walk_action == WALK_EXTEND) begin
      tb_q[rec_idx_q].end_elem <= step_end;
    end
    if (tb_alloc) begin
      tb_q[tb_tail_q[TbIdxW-1:0]] <= tb_new;
    end
    if (tlb_rsp_valid_i) begin
      tb_q[rsp_idx].translated <= 1'b1;
      tb_q[rsp_idx].ppn <= tlb_rsp_i.ppn;
      tb_q[rsp_idx].huge_page <= tlb_rsp_i.huge;
      tb_q[rsp_idx].page_fault <= tlb_rsp_i.status == TLB_PAGE_FAULT;
      tb_q[rsp_idx].access_fault <= tlb_rsp_i.status == TLB_ACCESS_FAULT;
    end
    if (res_go) begin
      tb_q[res_idx].outcome <= res_outcome;
    end
  end

  // TLB requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlb_req_valid_q <= 1'b0;
      tlb_req_q <= '0;
      tlb_pend_q <= '0;
      tlb_id_q <= '0;
      rsp_id_q <= '0;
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
      tlb_pend_q <= tlb_pend_q + TlbCountW'(walk_action == WALK_PAGE) - TlbCountW'(tlb_rsp_valid_i);
      if (tlb_rsp_valid_i) begin
        rsp_id_q <= rsp_id_q + 1'b1;
      end
    end
  end

  // Pre-pass result and mask prefetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepass_valid_q <= 1'b0;
      prepass_q <= '0;
      px_rq_valid_q <= 1'b0;
      px_rq_q <= '0;
      mask_ptr_q <= '0;
      mask_word_q <= '0;
      mask_started_q <= 1'b0;
    end else begin
      prepass_valid_q <= pp_valid;
      if (pp_valid) begin
        prepass_q <= pp;
      end

      // A request of a flushed slot is withdrawn, as the sequencer drops that slot
      if (mask_issue) begin
        px_rq_valid_q <= 1'b1;
        px_rq_q <= '0;
        px_rq_q.slot <= mask_insn.slot;
        px_rq_q.ctx <= {mask_insn.tag, (CTX_W - LSU_TAG_W)'(mask_word)};
        px_rq_q.mask_valid <= 1'b1;
        px_rq_q.mask_base <= ELEM_IDX_W'({mask_word, 5'b0});
      end else if (px_rq_ready_i || px_rq_flushed) begin
        px_rq_valid_q <= 1'b0;
      end

      if (mask_active && (mask_skip || (mask_issue && mask_word == mask_last_word))) begin
        mask_ptr_q <= mask_ptr_q + 1'b1;
        mask_started_q <= 1'b0;
      end else if (mask_issue) begin
        mask_started_q <= 1'b1;
        mask_word_q <= mask_word + 1'b1;
      end
    end
  end

  // Run to the data unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_valid_q <= 1'b0;
      txn_q <= '0;
    end else if (data_send) begin
      txn_valid_q <= 1'b1;
      txn_q <= txn_new;
    end else if (txn_ready_i) begin
      txn_valid_q <= 1'b0;
    end
  end

  // A kill waits for every translation still owed, including those of a
  // pre-pass that has stopped at a fault
  assign kill_busy_o = tlb_pend_q != '0;

  assign idle_o = insn_empty && !txn_valid_q && tlb_pend_q == '0 && !px_rq_valid_q;

  assign tlb_req_valid_o = tlb_req_valid_q;
  assign tlb_req_o = tlb_req_q;
  assign prepass_valid_o = prepass_valid_q;
  assign prepass_o = prepass_q;
  assign px_rq_flushed = slot_flushed(flush_i, px_rq_q.slot);
  assign px_rq_valid_o = px_rq_valid_q;
  assign px_rq_o = px_rq_q;
  assign px_opnd_ready_o = rst_ni && (word_stale || word_pop);
  assign dx_rq_valid_o = 1'b0;
  assign dx_rq_o = '0;
  assign dx_opnd_ready_o = 1'b0;
  assign txn_valid_o = txn_valid_q;
  assign txn_o = txn_q;

  // Handshakes and invariants
  `MVU_ASSERT_STABLE(TlbReqStable, tlb_req_valid_o, tlb_req_ready_i, tlb_req_o, clk_i, rst_ni)
  `MVU_ASSERT(PxReqStable,
              px_rq_valid_o && !px_rq_ready_i && !px_rq_flushed |=> px_rq_valid_o && $stable
              (px_rq_o), clk_i, rst_ni)
  `MVU_ASSERT_STABLE(TxnStable, txn_valid_o, txn_ready_i, txn_o, clk_i, rst_ni)
  `MVU_ASSERT(TlbRspExpected, tlb_rsp_valid_i |-> rsp_fifo_valid && tlb_pend_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(TlbRspInOrder, tlb_rsp_valid_i |-> tlb_rsp_i.id == rsp_id_q, clk_i, rst_ni)
  `MVU_ASSERT(TlbPendingTracked, rsp_count == tlb_pend_q, clk_i, rst_ni)
  `MVU_ASSERT(TlbRspRoom, walk_action == WALK_PAGE |-> rsp_fifo_ready, clk_i, rst_ni)
  `MVU_ASSERT(TbNoOverflow, tb_alloc |-> tb_has_room, clk_i, rst_ni)
  `MVU_ASSERT(UnitStrideOnly, accept |-> disp_i.uop.mem.mop == MOP_UNIT, clk_i, rst_ni)
  `MVU_ASSERT(MaskWordInOrder, word_ready |-> px_opnd_i.ctx[WordW-1:0] == cur_elem[VL_W-1:5],
              clk_i, rst_ni)
  `MVU_ASSERT(NoIndexOperands, !dx_opnd_valid_i, clk_i, rst_ni)
  `MVU_ASSERT(DeadNeverSends, txn_valid_o && !$past(txn_valid_o) |-> !$past
                              (slot_flushed(flush_i, txn_o.slot)), clk_i, rst_ni)

endmodule
