// Operand queue of one requester. The entry at the tail is assembled in
// place: each operand is written there in the cycle after its bank read, and
// the push adds slot, ctx, mask and the operands present and makes the entry
// visible. Absent operands read as zero through the output select, so they
// are never written. A flush marks the beats of flushed slots dead in place,
// and a dead beat at the head is dropped without being presented.
`include "mvu_assert.svh"

module mvu_vrf_opq
  import mvu_pkg::*;
#(
  localparam int unsigned NumOpnds = 3,
  parameter int unsigned DEPTH = 2,
  // Sized default, because Verilator 5.052 takes an override of 1 for '1
  parameter logic [NumOpnds-1:0] READS = {NumOpnds{1'b1}},
  parameter bit MASK = 1'b1,
  localparam int unsigned CountW = $clog2(DEPTH + 1),
  localparam int unsigned NumRead = 32'(READS[0]) + 32'(READS[1]) + 32'(READS[2]),
  // Operands travel packed, read operands only, because constant fields on a
  // module boundary cost a buffer per bit in hierarchical synthesis
  localparam int unsigned DataW = (NumRead > 0) ? NumRead * GROUP_W : 1
) (
  input logic   clk_i,
  input logic   rst_ni,
  input flush_t flush_i,

  // Assembly of the tail entry. Rows without operands or mask bits leave
  // those inputs unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [   NumOpnds-1:0] fill_i,
  input logic [      DataW-1:0] fill_data_i,
  input logic [   NumOpnds-1:0] push_present_i,
  input logic [MASK_STEP_W-1:0] push_mask_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                   push_i,
  input logic [     SLOT_W-1:0] push_slot_i,
  input logic [      CTX_W-1:0] push_ctx_i,

  output logic                   pop_valid_o,
  input  logic                   pop_ready_i,
  output logic [     SLOT_W-1:0] pop_slot_o,
  output logic [      CTX_W-1:0] pop_ctx_o,
  output logic [      DataW-1:0] pop_data_o,
  output logic [MASK_STEP_W-1:0] pop_mask_o,
  output logic [     CountW-1:0] count_next_o
);

  logic [SLOT_W-1:0] slot_q[DEPTH];
  logic [ CTX_W-1:0] ctx_q [DEPTH];
  logic [DEPTH-1:0] dead_d, dead_q;
  logic [DEPTH-1:0] head_d, head_q;
  logic [DEPTH-1:0] tail_d, tail_q;
  logic [CountW-1:0] count_d, count_q;
  logic head_dead;
  logic pop;

  // Pointers are one-hot, so entry selects need no decoding
  function automatic logic [DEPTH-1:0] next_ptr(input logic [DEPTH-1:0] ptr);
    return (DEPTH > 1) ? {ptr[DEPTH-2:0], ptr[DEPTH-1]} : ptr;
  endfunction

  assign head_dead   = (dead_q & head_q) != '0;
  assign pop_valid_o = count_q != '0 && !head_dead;
  assign pop         = count_q != '0 && (head_dead || pop_ready_i);

  always_comb begin
    head_d  = pop ? next_ptr(head_q) : head_q;
    tail_d  = push_i ? next_ptr(tail_q) : tail_q;
    count_d = count_q + CountW'(push_i) - CountW'(pop);

    // Dead marks
    for (int entry = 0; entry < DEPTH; entry++) begin
      dead_d[entry] = dead_q[entry] || (flush_i.valid && flush_i.slots[slot_q[entry]]);
    end
    dead_d &= ~(tail_q &{DEPTH{push_i}});
  end

  assign count_next_o = count_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= DEPTH'(1);
      tail_q  <= DEPTH'(1);
      count_q <= '0;
      dead_q  <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      dead_q  <= dead_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (push_i && tail_q[entry]) begin
        slot_q[entry] <= push_slot_i;
        ctx_q[entry]  <= push_ctx_i;
      end
    end
  end

  // Operand fields of the row, packed in the order a, b, c
  if (NumRead == 0) begin : g_no_data
    assign pop_data_o = '0;
  end

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
    if (READS[opnd]) begin : g_field
      localparam int unsigned Offset = (opnd > 0 ? 32'(READS[0]) : 0) +
          (opnd > 1 ? 32'(READS[1]) : 0);

      logic [GROUP_W-1:0] data_q   [DEPTH];
      logic [  DEPTH-1:0] present_q;

      always_ff @(posedge clk_i) begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (fill_i[opnd] && tail_q[entry]) begin
            data_q[entry] <= fill_data_i[Offset*GROUP_W+:GROUP_W];
          end
          if (push_i && tail_q[entry]) begin
            present_q[entry] <= push_present_i[opnd];
          end
        end
      end

      always_comb begin
        pop_data_o[Offset*GROUP_W+:GROUP_W] = '0;
        for (int entry = 0; entry < DEPTH; entry++) begin
          pop_data_o[Offset*GROUP_W+:GROUP_W] |=
              (head_q[entry] && present_q[entry]) ? data_q[entry] : '0;
        end
      end
    end
  end

  if (MASK) begin : g_mask
    logic [MASK_STEP_W-1:0] mask_q[DEPTH];

    always_ff @(posedge clk_i) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push_i && tail_q[entry]) begin
          mask_q[entry] <= push_mask_i;
        end
      end
    end

    always_comb begin
      pop_mask_o = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        pop_mask_o |= head_q[entry] ? mask_q[entry] : '0;
      end
    end
  end else begin : g_no_mask
    assign pop_mask_o = '0;
  end

  always_comb begin
    pop_slot_o = '0;
    pop_ctx_o  = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      pop_slot_o |= head_q[entry] ? slot_q[entry] : '0;
      pop_ctx_o |= head_q[entry] ? ctx_q[entry] : '0;
    end
  end

  `MVU_ASSERT_INIT(DepthNonZero, DEPTH > 0)
  `MVU_ASSERT(PointersOneHot, $onehot(head_q) && $onehot(tail_q), clk_i, rst_ni)
  `MVU_ASSERT(NoOverflow, push_i |-> count_q != CountW'(DEPTH) || pop, clk_i, rst_ni)
  `MVU_ASSERT(FillFreeEntry, fill_i != '0 |-> count_q != CountW'(DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(FillOnlyRead, (fill_i & ~READS) == '0, clk_i, rst_ni)
  `MVU_ASSERT(DeadOnlyFlushed, pop_valid_o |-> (dead_q & head_q) == '0, clk_i, rst_ni)
  `MVU_ASSERT(PushNotFlushed, push_i && flush_i.valid |-> !flush_i.slots[push_slot_i], clk_i,
              rst_ni)

endmodule
