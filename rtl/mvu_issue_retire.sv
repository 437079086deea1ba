// Retire table for in-order responses and the architectural vector CSRs. The
// head entry responds when its slot reports completion (compute) or a finished
// pre-pass (memory), or at once for vset*, CSR and illegal entries. A kill cuts
// the table back to the commit pointer's entry. After a trap response nothing
// more responds until the kill that follows it is done.
`include "mvu_assert.svh"

module mvu_issue_retire
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     push_i,
    input  rt_entry_t                push_entry_i,
    output logic                     full_o,
    output logic                     full_next_o,
    output logic                     empty_o,
    input  slot_info_t               slot_info_i   [NUM_SLOTS],
    input  commit_ptr_t              commit_ptr_i,
    input  logic                     kill_i,
    input  logic                     kill_done_i,
    output logic                     resp_valid_o,
    input  logic                     resp_ready_i,
    output resp_t                    resp_o,
    output logic                     retire_valid_o,
    output logic        [SLOT_W-1:0] retire_slot_o,
    output csr_state_t               arch_csr_o,
    output logic                     arch_vxsat_o,
    output logic                     fault_seen_o
);

  localparam int unsigned IndexW = $clog2(RT_DEPTH);
  localparam int unsigned PtrW = IndexW + 1;

  rt_entry_t entries_q[RT_DEPTH];
  logic [PtrW-1:0] head_d, head_q;
  logic [PtrW-1:0] tail_d, tail_q;
  logic [PtrW-1:0] count, count_next;
  logic [RT_DEPTH-1:0] in_use;
  logic block_d, block_q;
  csr_state_t arch_csr_d, arch_csr_q;
  logic arch_vxsat_d, arch_vxsat_q;

  assign count = tail_q - head_q;
  assign empty_o = (count == '0);
  assign full_o = (count == PtrW'(RT_DEPTH));
  assign count_next = tail_d - head_d;
  assign full_next_o = (count_next == PtrW'(RT_DEPTH));
  assign arch_csr_o = arch_csr_q;
  assign arch_vxsat_o = arch_vxsat_q;

  always_comb begin
    for (int index = 0; index < RT_DEPTH; index++) begin
      in_use[index] = PtrW'(IndexW'(IndexW'(index) - head_q[IndexW-1:0])) < count;
    end
  end

  // Head entry and its slot
  rt_entry_t  head;
  slot_info_t head_slot;
  logic head_ready, head_trap, fire;

  assign head = entries_q[head_q[IndexW-1:0]];
  assign head_slot = slot_info_i[head.slot];

  always_comb begin
    unique case (head.kind)
      KIND_VECTOR: begin
        if (head.mem) begin
          head_ready = head_slot.valid && (head_slot.prepass_done || head_slot.fault);
          head_trap  = head_slot.fault;
        end else begin
          head_ready = head_slot.valid && head_slot.complete;
          head_trap  = 1'b0;
        end
      end
      KIND_TRAP: begin
        head_ready = 1'b1;
        head_trap  = 1'b1;
      end
      default: begin
        head_ready = 1'b1;
        head_trap  = 1'b0;
      end
    endcase
  end

  assign resp_valid_o = !empty_o && head_ready && !block_q;
  assign fire = resp_valid_o && resp_ready_i;
  assign retire_valid_o = fire && (head.kind == KIND_VECTOR);
  assign retire_slot_o = head.slot;

  // Response payload
  logic head_mem, head_compute, head_trimmed;

  assign head_mem = (head.kind == KIND_VECTOR) && head.mem;
  assign head_compute = (head.kind == KIND_VECTOR) && !head.mem;
  assign head_trimmed = head_mem && head_slot.trim;

  // The payload is driven only with a response, so it leaves reset known
  // although the queue entries behind it are not reset.
  always_comb begin
    resp_o = '0;
    if (resp_valid_o) begin
      resp_o.tag = head.tag;
      resp_o.trap = head_trap;
      resp_o.vl = head_trimmed ? VL_W'(head_slot.elem) : head.csr_after.vl;
      if (head.kind == KIND_TRAP) begin
        resp_o.cause  = CAUSE_ILLEGAL_INSN;
        resp_o.tval   = XLEN'(head.insn);
        resp_o.vstart = head.csr_after.vstart;
      end else if (head_mem && head_trap) begin
        resp_o.cause  = head_slot.cause;
        resp_o.tval   = head_slot.tval;
        resp_o.vstart = VSTART_W'(head_slot.elem);
      end
      if (head_compute) begin
        resp_o.fflags = head_slot.fflags;
        resp_o.vxsat  = head_slot.vxsat;
        resp_o.scalar = head_slot.scalar;
      end else if (head.kind == KIND_LOCAL) begin
        resp_o.scalar = head.result;
      end
    end
  end

  // Architectural CSRs follow retire order
  always_comb begin
    arch_csr_d   = arch_csr_q;
    arch_vxsat_d = arch_vxsat_q;
    if (fire) begin
      if (!head_trap) begin
        arch_csr_d = head.csr_after;
        if (head_trimmed) arch_csr_d.vl = VL_W'(head_slot.elem);
        if (head.vxsat_we) begin
          arch_vxsat_d = head.vxsat_value;
        end else if (head_compute) begin
          arch_vxsat_d = arch_vxsat_q | head_slot.vxsat;
        end
      end else if (head_mem) begin
        arch_csr_d.vstart = VSTART_W'(head_slot.elem);
      end
    end
  end

  // Kill, cut back to pointer
  logic [RT_DEPTH-1:0] pointer_match;
  logic [  IndexW-1:0] pointer_index;
  logic [  IndexW-1:0] pointer_offset;

  always_comb begin
    pointer_index = '0;
    for (int index = 0; index < RT_DEPTH; index++) begin
      pointer_match[index] = in_use[index] && entries_q[index].kind == KIND_VECTOR &&
          entries_q[index].slot == commit_ptr_i.slot;
      if (pointer_match[index]) pointer_index = IndexW'(index);
    end
    pointer_offset = pointer_index - head_q[IndexW-1:0];
  end

  always_comb begin
    head_d = head_q + PtrW'(fire);
    tail_d = tail_q + PtrW'(push_i);
    if (kill_i && (block_q || (fire && head_trap))) begin
      // Everything left is younger than a responded trap. We do not use the
      // commit pointer here because its slot may already be free.
      tail_d = head_d;
    end else if (kill_i && commit_ptr_i.valid) begin
      if (pointer_match != '0) begin
        tail_d = head_q + PtrW'(pointer_offset) + PtrW'(commit_ptr_i.committed);
      end else begin
        // Pointer entry already responded
        tail_d = head_d;
      end
    end
  end

  // Trap blocks younger responses
  always_comb begin
    block_d = block_q;
    if (fire && head_trap) block_d = 1'b1;
    if (kill_done_i) block_d = 1'b0;
  end

  // Pre-pass fault arms trap hold
  always_comb begin
    fault_seen_o = 1'b0;
    for (int index = 0; index < RT_DEPTH; index++) begin
      if (in_use[index] && entries_q[index].kind == KIND_VECTOR) begin
        fault_seen_o |= slot_info_i[entries_q[index].slot].valid &&
            slot_info_i[entries_q[index].slot].fault;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      block_q <= 1'b0;
      arch_csr_q <= CSR_RESET;
      arch_vxsat_q <= 1'b0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      block_q <= block_d;
      arch_csr_q <= arch_csr_d;
      arch_vxsat_q <= arch_vxsat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) entries_q[tail_q[IndexW-1:0]] <= push_entry_i;
  end

  `MVU_ASSERT(NoPushWhenFull, push_i |-> !full_o, clk_i, rst_ni)
  `MVU_ASSERT(NoPushInKillCycle, push_i |-> !kill_i, clk_i, rst_ni)
  `MVU_ASSERT(CountInRange, count <= PtrW'(RT_DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(AtMostOnePointerEntry, $onehot0(pointer_match), clk_i, rst_ni)
  `MVU_ASSERT_STABLE(ResponseStable, resp_valid_o, resp_ready_i, resp_o, clk_i, rst_ni)
  `MVU_ASSERT(KillKeepsReadyHead, kill_i && resp_valid_o |=> !empty_o || $past(fire), clk_i, rst_ni)

endmodule
