// Operand queue of one requester, head always at position 0. The position
// after the last visible beat is assembled in place: each operand is written
// there in the cycle after its bank read, and the push adds slot, ctx and mask
// and makes the beat visible. A pop moves every position down by one, so the
// outputs need no select. Operands a request leaves out are cleared at the
// push and read as zero. A flush marks the beats of flushed slots dead in
// place, and a dead beat at the head is dropped without being presented.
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

  // Assembly of the next entry. Rows without operands or mask bits leave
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

  // Room for one more entry after this cycle: with this cycle's pop, if the
  // head beat stays, and if the head beat leaves
  output logic room_o,
  output logic room_hold_o,
  output logic room_pop_o
);

  logic [SLOT_W-1:0] slot_q[DEPTH];
  logic [ CTX_W-1:0] ctx_q [DEPTH];
  logic [DEPTH-1:0] dead_d, dead_q;
  logic [DEPTH-1:0] flushed;
  logic [CountW-1:0] count_d, count_q;
  logic             head_dead;
  logic             pop;
  // One-hot position of the entry in assembly, counted after this cycle's pop
  logic [DEPTH-1:0] target;
  logic [DEPTH-1:0] push_at;

  assign head_dead   = dead_q[0];
  assign pop_valid_o = count_q != '0 && !head_dead;
  assign pop         = count_q != '0 && (head_dead || pop_ready_i);
  assign count_d     = count_q + CountW'(push_i) - CountW'(pop);

  // Without a pop there is room unless the push fills the queue
  assign room_hold_o = 32'(count_q) + 32'(push_i) < DEPTH;
  assign room_pop_o  = room_hold_o || count_q != '0;
  assign room_o      = room_hold_o || pop;

  always_comb begin
    for (int pos = 0; pos < DEPTH; pos++) begin
      target[pos]  = 32'(count_q) == pos + 32'(pop);
      push_at[pos] = push_i && target[pos];
      flushed[pos] = dead_q[pos] || (flush_i.valid && flush_i.slots[slot_q[pos]]);
    end

    // Dead marks move with their beats
    for (int pos = 0; pos < DEPTH; pos++) begin
      if (pop && pos + 1 < DEPTH) begin
        dead_d[pos] = flushed[(pos+1)%DEPTH];
      end else begin
        dead_d[pos] = flushed[pos];
      end
    end
    dead_d &= ~push_at;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      dead_q  <= '0;
    end else begin
      count_q <= count_d;
      dead_q  <= dead_d;
    end
  end

  // Slot and ctx
  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < DEPTH; pos++) begin
      if (push_at[pos]) begin
        slot_q[pos] <= push_slot_i;
        ctx_q[pos]  <= push_ctx_i;
      end else if (pop && pos + 1 < DEPTH) begin
        slot_q[pos] <= slot_q[(pos+1)%DEPTH];
        ctx_q[pos]  <= ctx_q[(pos+1)%DEPTH];
      end
    end
  end

  assign pop_slot_o = slot_q[0];
  assign pop_ctx_o  = ctx_q[0];

  // Operand fields of the row, packed in the order a, b, c
  if (NumRead == 0) begin : g_no_data
    assign pop_data_o = '0;
  end

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
    if (READS[opnd]) begin : g_field
      localparam int unsigned Offset = (opnd > 0 ? 32'(READS[0]) : 0) +
          (opnd > 1 ? 32'(READS[1]) : 0);

      logic [GROUP_W-1:0] data_q[DEPTH];
      logic [  DEPTH-1:0] load;
      logic [  DEPTH-1:0] clear;
      logic [  DEPTH-1:0] shift;
      logic [  DEPTH-1:0] hold;

      // One-hot selects per position, so each bit takes a single AND-OR
      always_comb begin
        for (int pos = 0; pos < DEPTH; pos++) begin
          load[pos]  = fill_i[opnd] && target[pos];
          clear[pos] = push_at[pos] && !push_present_i[opnd];
          shift[pos] = !load[pos] && !clear[pos] && pop && pos + 1 < DEPTH;
          hold[pos]  = !load[pos] && !clear[pos] && !shift[pos];
        end
      end

      always_ff @(posedge clk_i) begin
        for (int pos = 0; pos < DEPTH; pos++) begin
          data_q[pos] <= ({GROUP_W{load[pos]}} & fill_data_i[Offset*GROUP_W+:GROUP_W]) |
              ({GROUP_W{shift[pos]}} & data_q[(pos+1)%DEPTH]) | ({GROUP_W{hold[pos]}} & data_q[pos]);
        end
      end

      assign pop_data_o[Offset*GROUP_W+:GROUP_W] = data_q[0];

      `MVU_ASSERT(FillNotCleared, (load & clear) == '0, clk_i, rst_ni)
    end
  end

  if (MASK) begin : g_mask
    logic [MASK_STEP_W-1:0] mask_q[DEPTH];

    always_ff @(posedge clk_i) begin
      for (int pos = 0; pos < DEPTH; pos++) begin
        if (push_at[pos]) begin
          mask_q[pos] <= push_mask_i;
        end else if (pop && pos + 1 < DEPTH) begin
          mask_q[pos] <= mask_q[(pos+1)%DEPTH];
        end
      end
    end

    assign pop_mask_o = mask_q[0];
  end else begin : g_no_mask
    assign pop_mask_o = '0;
  end

  `MVU_ASSERT_INIT(DepthNonZero, DEPTH > 0)
  `MVU_ASSERT(CountInRange, 32'(count_q) <= DEPTH, clk_i, rst_ni)
  `MVU_ASSERT(NoOverflow, push_i |-> count_q != CountW'(DEPTH) || pop, clk_i, rst_ni)
  `MVU_ASSERT(FillFreeEntry, fill_i != '0 |-> count_q != CountW'(DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(FillOnlyRead, (fill_i & ~READS) == '0, clk_i, rst_ni)
  `MVU_ASSERT(RoomMatchesCount, room_o == (32'(count_d) < DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(DeadOnlyFlushed, pop_valid_o |-> !dead_q[0], clk_i, rst_ni)
  `MVU_ASSERT(PushNotFlushed, push_i && flush_i.valid |-> !flush_i.slots[push_slot_i], clk_i,
              rst_ni)

endmodule
