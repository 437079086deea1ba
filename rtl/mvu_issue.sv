// Issue unit. Instructions leave the issue queue in order into a two-stage
// decode, where vset* and the vector CSR instructions update a running CSR
// copy, and then wait in a dispatch register for a slot in mvu_seq. Every
// instruction takes a retire-table entry in program order. A trap holds decode
// until the kill that follows it is done, and that kill reloads the running
// copy from the architectural one.
`include "mvu_assert.svh"

module mvu_issue
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input  logic                     clk_i,
    // Ready is gated with the reset, so an instruction can be taken in the
    // first cycle after the release
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     issue_valid_i,
    output logic                     issue_ready_o,
    input  issue_req_t               issue_i,
    input  logic                     kill_i,
    output logic                     kill_done_o,
    output logic                     resp_valid_o,
    input  logic                     resp_ready_i,
    output resp_t                    resp_o,
    output logic                     disp_valid_o,
    input  logic                     disp_ready_i,
    output uop_t                     disp_uop_o,
    input  logic        [SLOT_W-1:0] disp_slot_i,
    input  slot_info_t               slot_info_i    [NUM_SLOTS],
    input  commit_ptr_t              commit_ptr_i,
    output logic                     retire_valid_o,
    output logic        [SLOT_W-1:0] retire_slot_o,
    input  logic                     lsu_kill_busy_i,
    output logic                     mem_idle_o
);

  localparam int unsigned IqCountW = $clog2(IQ_DEPTH + 1);
  localparam int unsigned MemCountW = $clog2(IQ_DEPTH + 3);

  function automatic logic is_mem_opcode(input logic [6:0] opcode);
    return opcode == 7'b0000111 || opcode == 7'b0100111;
  endfunction

  logic kill_q, killing_q, kill_done_q;
  logic hold_illegal_q, hold_fault_q;
  logic ff_wait_q, ff_slot_valid_q;
  logic [SLOT_W-1:0] ff_slot_q;
  csr_state_t run_d, run_q;
  csr_state_t arch_csr;
  logic arch_vxsat;
  logic rt_empty, rt_full, rt_full_next, fault_seen;

  // Issue queue
  logic iq_valid, iq_pop, iq_push_ready;
  issue_req_t iq_head;
  logic [IqCountW-1:0] iq_count;

  assign issue_ready_o = rst_ni && !killing_q && iq_push_ready;

  mvu_fifo #(
      .DEPTH (IQ_DEPTH),
      .data_t(issue_req_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (kill_q),
      .push_valid_i(issue_valid_i && rst_ni && !killing_q),
      .push_ready_o(iq_push_ready),
      .push_data_i (issue_i),
      .pop_valid_o (iq_valid),
      .pop_ready_i (iq_pop),
      .pop_data_o  (iq_head),
      .count_o     (iq_count)
  );

  // Decode
  dec_t d1_dec;
  logic d1_waits_retire;
  logic d1_go;
  logic d2_valid_q, d2_advance;
  dec_t d2_q;
  staged_t d2_resolved;
  logic s3_valid_q, s3_vector, s3_open, s3_fire;
  staged_t s3_q;
  logic pipe_empty;

  mvu_issue_decode u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (iq_valid),
      .req_i         (iq_head),
      .csr_i         (run_q),
      .vxsat_i       (arch_vxsat),
      .dec_o         (d1_dec),
      .waits_retire_o(d1_waits_retire)
  );

  // A CSR access to vxsat or vcsr waits until every older instruction has retired
  assign pipe_empty = !d2_valid_q && !s3_valid_q && rt_empty;

  assign d1_go = iq_valid && !killing_q && !hold_illegal_q && !hold_fault_q &&
      !ff_wait_q && (!d1_waits_retire || pipe_empty) && (!d2_valid_q || d2_advance);
  assign iq_pop = d1_go;

  mvu_issue_resolve u_resolve (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(d2_valid_q),
      .dec_i(d2_q),
      .staged_o(d2_resolved)
  );

  assign d2_advance = d2_valid_q && (!s3_valid_q || s3_fire) && !hold_fault_q && !kill_q;

  // Dispatch register. A compute uop also waits for a clear commit pointer
  // because the ready of mvu_seq is a register that does not look at the uop.
  logic disp_valid_d, disp_valid_q;
  logic s3_valid_d, s3_vector_d, hold_fault_d;
  logic disp_fire;

  assign s3_vector = (s3_q.kind == KIND_VECTOR);
  assign s3_open = s3_valid_q && !rt_full && !hold_fault_q && !kill_q;
  assign disp_valid_o = disp_valid_q;
  assign disp_uop_o = s3_q.uop;
  assign disp_fire = disp_valid_q && disp_ready_i &&
      (s3_q.uop.unit == UNIT_LSU || !commit_ptr_i.valid);
  assign s3_fire = s3_vector ? disp_fire : s3_open;

  rt_entry_t rt_entry;
  logic rt_retire_valid;
  logic [SLOT_W-1:0] rt_retire_slot;
  logic retire_valid_q;
  logic [SLOT_W-1:0] retire_slot_q;

  always_comb begin
    rt_entry.tag = s3_q.tag;
    rt_entry.kind = s3_q.kind;
    rt_entry.slot = disp_slot_i;
    rt_entry.mem = s3_vector && (s3_q.uop.unit == UNIT_LSU);
    rt_entry.insn = s3_q.insn;
    rt_entry.result = s3_q.result;
    rt_entry.csr_after = s3_q.csr_after;
    rt_entry.vxsat_we = s3_q.vxsat_we;
    rt_entry.vxsat_value = s3_q.vxsat_value;
  end

  mvu_issue_retire u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (s3_fire),
      .push_entry_i  (rt_entry),
      .full_o        (rt_full),
      .full_next_o   (rt_full_next),
      .empty_o       (rt_empty),
      .slot_info_i   (slot_info_i),
      .commit_ptr_i  (commit_ptr_i),
      .kill_i        (kill_q),
      .kill_done_i   (kill_done_q),
      .resp_valid_o  (resp_valid_o),
      .resp_ready_i  (resp_ready_i),
      .resp_o        (resp_o),
      .retire_valid_o(rt_retire_valid),
      .retire_slot_o (rt_retire_slot),
      .arch_csr_o    (arch_csr),
      .arch_vxsat_o  (arch_vxsat),
      .fault_seen_o  (fault_seen)
  );

  // The retire report is registered because the response handshake that raises
  // it comes straight from the core.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_slot_q  <= '0;
    end else begin
      retire_valid_q <= rt_retire_valid;
      retire_slot_q  <= rt_retire_slot;
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_slot_o  = retire_slot_q;

  // Fault-only-first wait
  logic ff_resolved, ff_trim;
  logic [ELEM_IDX_W-1:0] ff_elem;

  assign ff_resolved = ff_slot_valid_q &&
      (slot_info_i[ff_slot_q].prepass_done || slot_info_i[ff_slot_q].fault);
  assign ff_trim = slot_info_i[ff_slot_q].trim;
  assign ff_elem = slot_info_i[ff_slot_q].elem;

  // Running CSR copy
  always_comb begin
    run_d = run_q;
    if (kill_done_q) begin
      run_d = arch_csr;
    end else if (d1_go) begin
      run_d = d1_dec.csr_after;
    end else if (ff_resolved && ff_trim) begin
      run_d.vl = VL_W'(ff_elem);
    end
  end

  // Memory instructions not dispatched
  logic [MemCountW-1:0] mem_count_d, mem_count_q;
  logic mem_in, mem_out;

  assign mem_in = issue_valid_i && issue_ready_o && is_mem_opcode(issue_i.insn[6:0]);
  assign mem_out = s3_fire && s3_q.mem_opcode;
  assign mem_count_d = kill_q ? '0 : mem_count_q + MemCountW'(mem_in) - MemCountW'(mem_out);
  assign mem_idle_o = (mem_count_q == '0);

  assign kill_done_o = kill_done_q;

  // Dispatch register next state
  always_comb begin
    s3_valid_d = s3_valid_q;
    if (kill_q) begin
      s3_valid_d = 1'b0;
    end else if (d2_advance) begin
      s3_valid_d = 1'b1;
    end else if (s3_fire) begin
      s3_valid_d = 1'b0;
    end
    s3_vector_d  = d2_advance ? (d2_resolved.kind == KIND_VECTOR) : s3_vector;
    hold_fault_d = !kill_done_q && (hold_fault_q || fault_seen);
  end

  assign disp_valid_d = s3_valid_d && s3_vector_d && !rt_full_next && !hold_fault_d && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
      killing_q <= 1'b0;
      kill_done_q <= 1'b0;
      hold_illegal_q <= 1'b0;
      hold_fault_q <= 1'b0;
      ff_wait_q <= 1'b0;
      ff_slot_valid_q <= 1'b0;
      ff_slot_q <= '0;
      run_q <= CSR_RESET;
      d2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      disp_valid_q <= 1'b0;
      mem_count_q <= '0;
    end else begin
      run_q <= run_d;
      mem_count_q <= mem_count_d;

      // Kill handshake. Ready drops in the flush cycle, so an instruction
      // presented there waits for kill done.
      kill_q <= kill_i;
      if (kill_i) begin
        killing_q <= 1'b1;
      end else if (kill_done_q) begin
        killing_q <= 1'b0;
      end
      kill_done_q  <= killing_q && !kill_done_q && rt_empty && !lsu_kill_busy_i;

      // Trap hold
      hold_fault_q <= hold_fault_d;
      if (kill_done_q) begin
        hold_illegal_q <= 1'b0;
      end else if (d1_go && d1_dec.kind == KIND_TRAP) begin
        hold_illegal_q <= 1'b1;
      end

      // Fault-only-first wait
      if (kill_q || ff_resolved) begin
        ff_wait_q <= 1'b0;
      end else if (d1_go && d1_dec.kind == KIND_VECTOR && d1_dec.ff) begin
        ff_wait_q <= 1'b1;
      end
      if (kill_q || ff_resolved) begin
        ff_slot_valid_q <= 1'b0;
      end else if (s3_fire && s3_vector && s3_q.ff) begin
        ff_slot_valid_q <= 1'b1;
        ff_slot_q <= disp_slot_i;
      end

      // Pipeline valid bits
      if (kill_q) begin
        d2_valid_q <= 1'b0;
      end else if (d1_go) begin
        d2_valid_q <= 1'b1;
      end else if (d2_advance) begin
        d2_valid_q <= 1'b0;
      end
      s3_valid_q   <= s3_valid_d;
      disp_valid_q <= disp_valid_d;
    end
  end

  // Stage payloads, no reset
  always_ff @(posedge clk_i) begin
    if (d1_go) d2_q <= d1_dec;
    if (d2_advance) s3_q <= d2_resolved;
  end

  `MVU_ASSERT(NoKillWhileKilling, kill_i |-> !killing_q, clk_i, rst_ni)
  `MVU_ASSERT(KillDoneIsPulse, kill_done_o |=> !kill_done_o, clk_i, rst_ni)
  `MVU_ASSERT(KillDoneLeavesNothing, kill_done_o |-> rt_empty && !d2_valid_q && !s3_valid_q, clk_i,
              rst_ni)
  `MVU_ASSERT(QueueEmptyAfterFlush, killing_q && !kill_q |-> iq_count == '0, clk_i, rst_ni)
  `MVU_ASSERT(FlushInsideKill, kill_q |-> killing_q, clk_i, rst_ni)
  `MVU_ASSERT(NoDecodeInFlush, d1_go |-> !kill_q, clk_i, rst_ni)
  `MVU_ASSERT(DispatchStable, s3_valid_q && !s3_fire && !kill_q |=> $stable(disp_uop_o), clk_i,
              rst_ni)
  `MVU_ASSERT(DispatchValidOfState, disp_valid_o == (s3_open && s3_vector), clk_i, rst_ni)
  `MVU_ASSERT(DispatchOnlyVector, disp_valid_o |-> s3_q.kind == KIND_VECTOR, clk_i, rst_ni)
  `MVU_ASSERT(DispatchToUnit, disp_valid_o |-> disp_uop_o.unit < UNIT_NONE, clk_i, rst_ni)
  `MVU_ASSERT(MemCountNoUnderflow, mem_out |-> mem_count_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(NoDecodeWhileHeld, d1_go |-> !hold_illegal_q && !hold_fault_q, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(ReadyKnown, issue_ready_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RespValidKnown, resp_valid_o, clk_i, rst_ni)

endmodule
