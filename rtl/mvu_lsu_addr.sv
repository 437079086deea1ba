// Address unit of the load-store path. Memory instructions are taken in program
// order and first run a translation pre-pass in mvu_lsu_addr_walk, which asks
// the TLB once per page and keeps each page run (or each active field element
// of a strided, indexed or segment access) in the translation buffer. Here the
// entries resolve in order into pre-pass results, and mvu_lsu_addr_send turns
// them into physical byte runs for mvu_lsu_data, so the data phase never asks
// the TLB again and never reads an index.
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

    // Pre-pass mask reads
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
    // The data phase works from the addresses kept by the pre-pass, so this
    // requester stays idle and index and mask groups are released for WAR at
    // completion.
    input  logic    dx_rq_ready_i,
    output op_req_t dx_rq_o,
    input  logic    dx_opnd_valid_i,
    output logic    dx_opnd_ready_o,
    input  opnd_t   dx_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Runs to the data unit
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
  localparam int unsigned WordW = CTX_W - LSU_TAG_W;

  typedef logic [InsnIdxW-1:0] insn_idx_t;
  typedef logic [InsnPtrW-1:0] insn_ptr_t;
  typedef logic [TbIdxW-1:0] tb_idx_t;
  typedef logic [TbPtrW-1:0] tb_ptr_t;

  function automatic logic slot_flushed(input flush_t flush, input logic [SLOT_W-1:0] slot);
    return flush.valid && flush.slots[slot];
  endfunction

  // Field element position
  function automatic logic [1:0] field_bits(input logic [2:0] nf);
    if (nf == 3'd0) return 2'd0;
    if (nf == 3'd1) return 2'd1;
    if (nf <= 3'd3) return 2'd2;
    return 2'd3;
  endfunction

  // Instruction ring, program order
  lsu_insn_t insn_q[InsnDepth];
  logic [XLEN-1:0] insn_start_q[InsnDepth];
  logic [InsnDepth-1:0] insn_valid_q;
  logic [InsnDepth-1:0] insn_dead_q;
  logic [InsnDepth-1:0] insn_ended_q;
  logic [InsnDepth-1:0] insn_stopped_q;
  logic [InsnDepth-1:0] insn_sent_q;
  logic [InsnDepth-1:0] insn_closed_q;

  // Access kind per instruction
  logic [InsnDepth-1:0] insn_elem_q;
  logic [InsnDepth-1:0] insn_indexed_q;
  logic [InsnDepth-1:0] insn_ordered_q;
  logic [InsnDepth-1:0] insn_seg_q;
  logic [2:0] insn_nf_q[InsnDepth];
  vsew_e insn_index_eew_q[InsnDepth];
  logic [VREG_W-1:0] insn_index_reg_q[InsnDepth];
  logic [1:0] insn_reg_step_q[InsnDepth];
  logic [XLEN-1:0] insn_stride_q[InsnDepth];
  insn_ptr_t insn_head_q, insn_tail_q, mask_ptr_q;
  insn_ptr_t walk_ptr;
  logic [LSU_TAG_W-1:0] tag_q;

  // Translation buffer
  tb_entry_t tb_q[TB_DEPTH];
  tb_ptr_t tb_res_q, tb_tail_q;
  tb_ptr_t tb_head;
  logic [TB_DEPTH-1:0] tb_follow_q;
  logic [PPN_W-1:0] follow_ppn_q;
  logic follow_huge_q;

  // Mask prefetch
  logic [WordW-1:0] mask_word_q;
  logic mask_started_q;

  // TLB responses
  logic [TlbCountW-1:0] tlb_pend_q;
  logic [TLB_ID_W-1:0] rsp_id_q;

  // Output registers
  logic prepass_valid_q;
  prepass_t prepass_q;
  logic px_rq_valid_q;
  op_req_t px_rq_q;
  logic px_rq_flushed;

  insn_idx_t head_idx;
  logic insn_empty;
  logic [TbPtrW-1:0] tb_count;
  logic tb_has_room;

  assign head_idx = insn_head_q[InsnIdxW-1:0];
  assign insn_empty = insn_tail_q == insn_head_q;
  assign tb_count = tb_tail_q - tb_head;
  assign tb_has_room = tb_count < TbPtrW'(TB_DEPTH);

  // Dispatch
  logic fault_now;
  logic accept;
  lsu_insn_t new_insn;
  logic new_elem, new_indexed;
  vsew_e new_eew;
  logic signed [3:0] new_emul;
  logic [XLEN-1:0] new_stride;

  // The ready is a register, so a uop can still be taken in the cycle a fault
  // resolves or in a flush cycle. Such a uop is younger than the fault and is
  // taken dead, and the kill of that fault flushes it.
  logic disp_ready_q;
  logic [InsnPtrW-1:0] insn_count_d;

  assign disp_ready_o = rst_ni && disp_ready_q;
  assign accept = disp_valid_i && disp_ready_o;

  // Element-wise access kinds
  assign new_indexed = disp_i.uop.mem.mop inside {MOP_INDEX_U, MOP_INDEX_O};
  assign new_elem = disp_i.uop.mem.mop != MOP_UNIT ||
      (disp_i.uop.mem.umop != UMOP_WHOLE && disp_i.uop.mem.nf != '0);
  assign new_eew = new_indexed ? disp_i.uop.sew : disp_i.uop.mem.eew;
  assign new_emul = $signed(
      {2'b00, new_eew}
  ) - $signed(
      {2'b00, disp_i.uop.sew}
  ) + $signed(
      {disp_i.uop.lmul[2], disp_i.uop.lmul}
  );
  assign new_stride = disp_i.uop.mem.mop == MOP_STRIDED ? disp_i.uop.rs2 :
      XLEN'({1'b0, disp_i.uop.mem.nf} + 4'd1) << disp_i.uop.mem.eew;

  always_comb begin
    new_insn.slot = disp_i.slot;
    new_insn.tag = tag_q;
    new_insn.store = disp_i.uop.op == OP_W'(LSU_STORE);
    new_insn.masked = !disp_i.uop.vm;
    new_insn.ff = disp_i.uop.mem.umop == UMOP_FF && disp_i.uop.op == OP_W'(LSU_LOAD);
    new_insn.eew = new_eew;
    new_insn.vreg = disp_i.uop.vd;
    new_insn.base = disp_i.uop.scalar;
    new_insn.vstart = VL_W'(disp_i.uop.vstart);
    new_insn.vl = disp_i.uop.vl;
  end

  // Runs of unmasked unit-stride segment accesses. Such an access covers at
  // most 512 bytes, so it moves in at most two runs, split at its page end or
  // 16 lines after its first line. We work out both runs in the cycles after
  // dispatch, well before the first translation can arrive, so the data phase
  // can send each run as soon as its first field element resolves.
  localparam int unsigned RunW = TXN_BYTES_W;
  localparam int unsigned RecipShift = 13;

  typedef logic [RunW-1:0] run_bytes_t;

  // Segment index of a field element, x / (nf + 1) as a multiply
  function automatic logic [RunW-1:0] segment_of(input logic [RunW-1:0] elem, input logic [2:0] nf);
    logic [RecipShift:0] recip;
    logic [RunW+RecipShift:0] product;
    unique case (nf)
      3'd0: recip = 14'd8192;
      3'd1: recip = 14'd4096;
      3'd2: recip = 14'd2731;
      3'd3: recip = 14'd2048;
      3'd4: recip = 14'd1639;
      3'd5: recip = 14'd1366;
      3'd6: recip = 14'd1171;
      default: recip = 14'd1024;
    endcase
    product = (RunW + RecipShift + 1)'(elem) * (RunW + RecipShift + 1)'(recip);
    return RunW'(product >> RecipShift);
  endfunction

  logic plan_in_valid_q, plan_mid_valid_q;
  insn_idx_t plan_in_idx_q, plan_mid_idx_q;
  logic [PAGE_OFFSET_W-1:0] plan_in_base_q;
  logic [VL_W-1:0] plan_in_vstart_q, plan_in_vl_q;
  logic [2:0] plan_in_nf_q, plan_mid_nf_q;
  vsew_e plan_in_eew_q, plan_mid_eew_q;
  run_bytes_t plan_mid_start_q, plan_mid_left_q, plan_mid_room_q;
  run_bytes_t plan_first_bytes_q[InsnDepth];
  run_bytes_t plan_rest_bytes_q[InsnDepth];
  logic [SEG_OFFSET_W-1:0] plan_first_last_q[InsnDepth];

  // Access bytes and room on the first page and in 16 lines
  logic [3:0] plan_fields;
  logic [PAGE_OFFSET_W:0] plan_start, plan_total, plan_page_room;
  logic [PAGE_OFFSET_W-1:0] plan_first_offset;
  run_bytes_t plan_line_room;

  assign plan_fields = {1'b0, plan_in_nf_q} + 4'd1;
  assign plan_start = ((PAGE_OFFSET_W + 1)'(plan_in_vstart_q) * (PAGE_OFFSET_W + 1)'(plan_fields)) <<
      plan_in_eew_q;
  assign plan_total = ((PAGE_OFFSET_W + 1)'(plan_in_vl_q) * (PAGE_OFFSET_W + 1)'(plan_fields)) <<
      plan_in_eew_q;
  assign plan_first_offset = plan_in_base_q + PAGE_OFFSET_W'(plan_start);
  assign plan_page_room = (PAGE_OFFSET_W + 1)'(1 << PAGE_OFFSET_W) - (PAGE_OFFSET_W + 1)'(
      plan_first_offset);
  assign plan_line_room = run_bytes_t'(512) - run_bytes_t'(plan_first_offset[4:0]);

  // First run, the rest and the segment of its last element
  run_bytes_t plan_first_bytes, plan_last_elem, plan_last_segment;

  assign plan_first_bytes = plan_mid_left_q < plan_mid_room_q ? plan_mid_left_q : plan_mid_room_q;
  assign plan_last_elem = (plan_mid_start_q + plan_first_bytes - 1'b1) >> plan_mid_eew_q;
  assign plan_last_segment = segment_of(plan_last_elem, plan_mid_nf_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_in_valid_q  <= 1'b0;
      plan_mid_valid_q <= 1'b0;
    end else begin
      plan_in_valid_q  <= accept;
      plan_mid_valid_q <= plan_in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      plan_in_idx_q <= insn_tail_q[InsnIdxW-1:0];
      plan_in_base_q <= disp_i.uop.scalar[PAGE_OFFSET_W-1:0];
      plan_in_vstart_q <= VL_W'(disp_i.uop.vstart);
      plan_in_vl_q <= disp_i.uop.vl;
      plan_in_nf_q <= disp_i.uop.mem.nf;
      plan_in_eew_q <= disp_i.uop.mem.eew;
    end
    if (plan_in_valid_q) begin
      plan_mid_idx_q <= plan_in_idx_q;
      plan_mid_nf_q <= plan_in_nf_q;
      plan_mid_eew_q <= plan_in_eew_q;
      plan_mid_start_q <= run_bytes_t'(plan_start);
      plan_mid_left_q <= run_bytes_t'(plan_total - plan_start);
      plan_mid_room_q <= plan_page_room < (PAGE_OFFSET_W + 1)'(plan_line_room) ?
          run_bytes_t'(plan_page_room) : plan_line_room;
    end
    if (plan_mid_valid_q) begin
      plan_first_bytes_q[plan_mid_idx_q] <= plan_first_bytes;
      plan_rest_bytes_q[plan_mid_idx_q]  <= plan_mid_left_q - plan_first_bytes;
      plan_first_last_q[plan_mid_idx_q]  <= SEG_OFFSET_W'(plan_last_segment << plan_mid_eew_q);
    end
  end

  // Pre-pass walker
  logic tb_alloc, tb_follow, rec_close, rec_last, rec_extend;
  tb_entry_t tb_new;
  tb_idx_t rec_idx;
  logic [VL_W-1:0] rec_end_elem;
  logic tlb_push;
  logic tlb_room;

  assign tlb_room = tlb_pend_q < TlbCountW'(TLB_MAX_OUTSTANDING);

  mvu_lsu_addr_walk #(
      .TB_DEPTH(TB_DEPTH)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .insn_i          (insn_q),
      .insn_dead_i     (insn_dead_q),
      .insn_ended_i    (insn_ended_q | insn_stopped_q),
      .insn_start_i    (insn_start_q),
      .insn_tail_i     (insn_tail_q),
      .walk_ptr_o      (walk_ptr),
      .insn_elem_i     (insn_elem_q),
      .insn_indexed_i  (insn_indexed_q),
      .insn_nf_i       (insn_nf_q),
      .insn_index_eew_i(insn_index_eew_q),
      .insn_stride_i   (insn_stride_q),
      .tb_i            (tb_q),
      .tb_tail_i       (tb_tail_q[TbIdxW-1:0]),
      .tb_has_room_i   (tb_has_room),
      .tb_alloc_o      (tb_alloc),
      .tb_new_o        (tb_new),
      .tb_follow_o     (tb_follow),
      .rec_idx_o       (rec_idx),
      .rec_close_o     (rec_close),
      .rec_last_o      (rec_last),
      .rec_extend_o    (rec_extend),
      .rec_end_elem_o  (rec_end_elem),
      .tlb_room_i      (tlb_room),
      .tlb_push_o      (tlb_push),
      .tlb_req_valid_o (tlb_req_valid_o),
      .tlb_req_ready_i (tlb_req_ready_i),
      .tlb_req_o       (tlb_req_o),
      .px_opnd_valid_i (px_opnd_valid_i),
      .px_opnd_ready_o (px_opnd_ready_o),
      .px_opnd_i       (px_opnd_i)
  );

  // TLB responses in request order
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
      .push_valid_i(tlb_push),
      .push_ready_o(rsp_fifo_ready),
      .push_data_i (tb_tail_q[TbIdxW-1:0]),
      .pop_valid_o (rsp_fifo_valid),
      .pop_ready_i (tlb_rsp_valid_i),
      .pop_data_o  (rsp_idx),
      .count_o     (rsp_count)
  );

  // Resolution, one run per cycle
  tb_idx_t   res_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tb_entry_t res_entry;
  lsu_insn_t res_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic res_go, res_ready, res_ends, res_hold, res_dead, res_fault, res_follow, res_take;
  logic res_rsp_now, res_translated, res_page_fault, res_access_fault;
  logic [PPN_W-1:0] res_ppn;
  logic res_huge;
  logic [VL_W-1:0] res_elem;
  tb_outcome_e res_outcome;
  logic pp_valid;
  prepass_t pp;

  // Resolution on translation arrival
  assign res_idx = tb_res_q[TbIdxW-1:0];
  assign res_entry = tb_q[res_idx];
  assign res_insn = insn_q[res_entry.insn];
  assign res_rsp_now = tlb_rsp_valid_i && rsp_fifo_valid && rsp_idx == res_idx &&
      tb_res_q != tb_tail_q;
  assign res_follow = tb_follow_q[res_idx];
  assign res_translated = res_entry.translated || res_rsp_now || res_follow;
  assign res_take = res_rsp_now || res_follow;
  assign res_ppn = res_rsp_now ? tlb_rsp_i.ppn : follow_ppn_q;
  assign res_huge = res_rsp_now ? tlb_rsp_i.huge : follow_huge_q;
  assign res_elem = res_entry.first_elem >> field_bits(insn_nf_q[res_entry.insn]);
  assign res_page_fault = res_rsp_now ? tlb_rsp_i.status == TLB_PAGE_FAULT : res_entry.page_fault;
  assign res_access_fault = res_rsp_now ? tlb_rsp_i.status == TLB_ACCESS_FAULT :
      res_entry.access_fault;
  assign res_ready = tb_res_q != tb_tail_q && res_entry.closed &&
      (res_entry.kind != TB_PAGE || res_translated);
  assign res_go = res_ready && !res_hold;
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
    pp.elem = ELEM_IDX_W'(res_elem);
    if (res_go) begin
      if (res_dead) begin
        res_outcome = TB_DROP;
      end else if (res_fault) begin
        res_outcome = TB_END;
        pp_valid = 1'b1;
        if (res_insn.ff && res_elem != '0) begin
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

  // Younger than the fault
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
  logic data_send, data_close;
  insn_idx_t send_insn, close_insn;

  mvu_lsu_addr_send #(
      .TB_DEPTH(TB_DEPTH)
  ) u_send (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .insn_i            (insn_q),
      .tb_i              (tb_q),
      .insn_dead_i       (insn_dead_q),
      .insn_sent_i       (insn_sent_q),
      .insn_elem_i       (insn_elem_q),
      .insn_ordered_i    (insn_ordered_q),
      .insn_seg_i        (insn_seg_q),
      .insn_nf_i         (insn_nf_q),
      .insn_reg_step_i   (insn_reg_step_q),
      .plan_first_bytes_i(plan_first_bytes_q),
      .plan_first_last_i (plan_first_last_q),
      .plan_rest_bytes_i (plan_rest_bytes_q),
      .tb_head_o         (tb_head),
      .tb_res_i          (tb_res_q),
      .res_go_i          (res_go),
      .res_outcome_i     (res_outcome),
      .res_take_i        (res_take),
      .res_ppn_i         (res_ppn),
      .res_huge_i        (res_huge),
      .send_o            (data_send),
      .send_insn_o       (send_insn),
      .close_o           (data_close),
      .close_insn_o      (close_insn),
      .txn_valid_o       (txn_valid_o),
      .txn_ready_i       (txn_ready_i),
      .txn_o             (txn_o)
  );

  // Mask and index prefetch
  insn_idx_t mask_idx;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_insn_t mask_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mask_active, mask_skip, mask_issue, mask_indexed;
  logic [WordW-1:0] mask_word, mask_last_word;
  logic [2:0] mask_shift;

  assign mask_idx = mask_ptr_q[InsnIdxW-1:0];
  assign mask_insn = insn_q[mask_idx];
  assign mask_indexed = insn_indexed_q[mask_idx];
  assign mask_active = mask_ptr_q != insn_tail_q;
  assign mask_shift = mask_indexed ? 3'(5 - int'(insn_index_eew_q[mask_idx])) : 3'd5;
  assign mask_word = mask_started_q ? mask_word_q : WordW'(mask_insn.vstart >> mask_shift);
  assign mask_last_word = WordW'((mask_insn.vl - 1'b1) >> mask_shift);
  assign mask_skip = !(mask_insn.masked || mask_indexed) || insn_dead_q[mask_idx] ||
      insn_ended_q[mask_idx] || insn_stopped_q[mask_idx] ||
      slot_flushed(
      flush_i, mask_insn.slot
  ) || mask_insn.vstart >= mask_insn.vl || (walk_ptr - insn_head_q) > (mask_ptr_q - insn_head_q);
  assign mask_issue = mask_active && !mask_skip && (!px_rq_valid_q || px_rq_ready_i);

  // Early end of an instruction. A run that ends its instruction waits while an
  // operand request of that slot is presented or being issued, because the slot
  // completes with the run's result. The instruction stops its prefetch and
  // walk at once, so the walker drops the words still owed and the request can
  // be taken.
  assign res_ends = res_ready && !res_dead && (res_fault || res_entry.kind == TB_EMPTY);
  assign res_hold = res_ends &&
      ((px_rq_valid_q && px_rq_q.slot == res_insn.slot) ||
      (mask_issue && mask_insn.slot == res_insn.slot));

  // Instruction freeing, oldest first
  logic insn_free;

  assign insn_free = !insn_empty && walk_ptr != insn_head_q && mask_ptr_q != insn_head_q &&
      (insn_closed_q[head_idx] || insn_dead_q[head_idx]) &&
      (tb_head == tb_tail_q || tb_q[tb_head[TbIdxW-1:0]].insn != head_idx);

  assign insn_count_d = insn_tail_q - insn_head_q + InsnPtrW'(accept) - InsnPtrW'(insn_free);

  // Dispatch ready, one cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_ready_q <= 1'b1;
    end else begin
      disp_ready_q <= insn_count_d != InsnPtrW'(InsnDepth) && !fault_now;
    end
  end

  // Instruction table state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insn_valid_q <= '0;
      insn_dead_q <= '0;
      insn_ended_q <= '0;
      insn_stopped_q <= '0;
      insn_sent_q <= '0;
      insn_closed_q <= '0;
      insn_head_q <= '0;
      insn_tail_q <= '0;
      tag_q <= '0;
    end else begin
      if (accept) begin
        insn_valid_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b1;
        insn_dead_q[insn_tail_q[InsnIdxW-1:0]] <= fault_now || slot_flushed(flush_i, disp_i.slot);
        insn_ended_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b0;
        insn_stopped_q[insn_tail_q[InsnIdxW-1:0]] <= 1'b0;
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
      if (res_ends) begin
        insn_stopped_q[res_entry.insn] <= 1'b1;
      end
      if (data_send) begin
        insn_sent_q[send_insn] <= 1'b1;
      end
      if (data_close) begin
        insn_closed_q[close_insn] <= 1'b1;
      end
    end
  end

  // The first element's address is summed at dispatch to keep a 64-bit add out
  // of the walker.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      insn_q[insn_tail_q[InsnIdxW-1:0]] <= new_insn;
      insn_start_q[insn_tail_q[InsnIdxW-1:0]] <= disp_i.uop.scalar +
          (XLEN'(disp_i.uop.vstart) << disp_i.uop.mem.eew);
      insn_elem_q[insn_tail_q[InsnIdxW-1:0]] <= new_elem;
      insn_indexed_q[insn_tail_q[InsnIdxW-1:0]] <= new_indexed;
      insn_ordered_q[insn_tail_q[InsnIdxW-1:0]] <=
          disp_i.uop.mem.mop == MOP_INDEX_O && disp_i.uop.op == OP_W'(LSU_LOAD);
      insn_nf_q[insn_tail_q[InsnIdxW-1:0]] <= new_elem ? disp_i.uop.mem.nf : '0;
      insn_seg_q[insn_tail_q[InsnIdxW-1:0]] <= new_elem && disp_i.uop.mem.mop == MOP_UNIT;
      insn_index_eew_q[insn_tail_q[InsnIdxW-1:0]] <= disp_i.uop.mem.eew;
      insn_index_reg_q[insn_tail_q[InsnIdxW-1:0]] <= disp_i.uop.vs2;
      insn_reg_step_q[insn_tail_q[InsnIdxW-1:0]] <= new_emul[3] ? 2'd0 :
          (new_emul[2] ? 2'd3 : new_emul[1:0]);
      insn_stride_q[insn_tail_q[InsnIdxW-1:0]] <= new_stride;
    end
  end

  // Translation buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_res_q  <= '0;
      tb_tail_q <= '0;
    end else begin
      if (tb_alloc) begin
        tb_tail_q <= tb_tail_q + 1'b1;
      end
      if (res_go) begin
        tb_res_q <= tb_res_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_close) begin
      tb_q[rec_idx].closed <= 1'b1;
      tb_q[rec_idx].last   <= rec_last;
    end
    if (rec_extend) begin
      tb_q[rec_idx].end_elem <= rec_end_elem;
    end
    if (tb_alloc) begin
      tb_q[tb_tail_q[TbIdxW-1:0]] <= tb_new;
      tb_follow_q[tb_tail_q[TbIdxW-1:0]] <= tb_follow;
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
    if (res_go && res_follow) begin
      tb_q[res_idx].ppn <= follow_ppn_q;
      tb_q[res_idx].huge_page <= follow_huge_q;
    end
  end

  // Shared page translation
  always_ff @(posedge clk_i) begin
    if (res_go && res_entry.kind == TB_PAGE && !res_follow) begin
      follow_ppn_q  <= res_rsp_now ? tlb_rsp_i.ppn : res_entry.ppn;
      follow_huge_q <= res_rsp_now ? tlb_rsp_i.huge : res_entry.huge_page;
    end
  end

  // TLB responses
  logic [TlbCountW-1:0] tlb_pend_d;

  assign tlb_pend_d = tlb_pend_q + TlbCountW'(tlb_push) - TlbCountW'(tlb_rsp_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlb_pend_q <= '0;
      rsp_id_q   <= '0;
    end else begin
      tlb_pend_q <= tlb_pend_d;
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

      // A request of a flushed slot is withdrawn because the sequencer drops
      // that slot.
      if (mask_issue) begin
        px_rq_valid_q <= 1'b1;
        px_rq_q <= '0;
        px_rq_q.slot <= mask_insn.slot;
        px_rq_q.ctx <= {mask_insn.tag, (CTX_W - LSU_TAG_W)'(mask_word)};
        px_rq_q.mask_valid <= mask_insn.masked;
        px_rq_q.mask_base <= ELEM_IDX_W'(ELEM_IDX_W'(mask_word) << mask_shift);
        px_rq_q.a.valid <= mask_indexed;
        px_rq_q.a.read <= mask_indexed;
        px_rq_q.a.group <= GROUP_IDX_W'({insn_index_reg_q[mask_idx], 1'b0}) +
            GROUP_IDX_W'(mask_word);
        px_rq_q.a.eew <= insn_index_eew_q[mask_idx];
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

  // A kill waits for every translation still owed, also those of a pre-pass
  // that stopped at a fault.
  logic kill_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_busy_q <= 1'b0;
    end else begin
      kill_busy_q <= tlb_pend_d != '0;
    end
  end

  assign kill_busy_o = kill_busy_q;

  assign idle_o = insn_empty && !txn_valid_o && tlb_pend_q == '0 && !px_rq_valid_q;

  assign prepass_valid_o = prepass_valid_q;
  assign prepass_o = prepass_q;
  assign px_rq_flushed = slot_flushed(flush_i, px_rq_q.slot);
  assign px_rq_valid_o = px_rq_valid_q;
  assign px_rq_o = px_rq_q;
  assign dx_rq_valid_o = 1'b0;
  assign dx_rq_o = '0;
  assign dx_opnd_ready_o = 1'b0;

  // Handshakes and invariants
  `MVU_ASSERT(PxReqStable,
              px_rq_valid_o && !px_rq_ready_i && !px_rq_flushed |=> px_rq_valid_o && $stable
              (px_rq_o), clk_i, rst_ni)
  `MVU_ASSERT(KillBusyTracksRequests, kill_busy_o == (tlb_pend_q != '0), clk_i, rst_ni)
  `MVU_ASSERT(TlbRspExpected, tlb_rsp_valid_i |-> rsp_fifo_valid && tlb_pend_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(TlbRspInOrder, tlb_rsp_valid_i |-> tlb_rsp_i.id == rsp_id_q, clk_i, rst_ni)
  `MVU_ASSERT(TlbPendingTracked, rsp_count == tlb_pend_q, clk_i, rst_ni)
  `MVU_ASSERT(TlbRspRoom, tlb_push |-> rsp_fifo_ready, clk_i, rst_ni)
  `MVU_ASSERT(FollowNeverAsks, res_rsp_now |-> !res_follow, clk_i, rst_ni)
  `MVU_ASSERT(NoIndexOperands, !dx_opnd_valid_i, clk_i, rst_ni)
  `MVU_ASSERT(NoRequestAtEnd, res_go && res_ends |-> !(px_rq_valid_q && px_rq_q.slot == pp.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(
      PlanBeforeWalk,
      tb_alloc |-> !(plan_in_valid_q && plan_in_idx_q == tb_new.insn) && !(plan_mid_valid_q && plan_mid_idx_q == tb_new.insn),
      clk_i, rst_ni)
  `MVU_ASSERT(ResolveInsideBuffer, tb_ptr_t'(tb_res_q - tb_head) <= tb_ptr_t'(tb_tail_q - tb_head),
              clk_i, rst_ni)

endmodule
