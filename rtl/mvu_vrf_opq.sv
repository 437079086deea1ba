// Operand queues of one requester, one per operand it reads plus the mask
// bits, all with the head at position 0. Each operand writes its own
// position in the cycle after its bank read, and a pop moves every position
// down by one, so the outputs need no select.
`include "mvu_assert.svh"

module mvu_vrf_opq
  import mvu_pkg::*;
#(
  localparam int unsigned NumOpnds = 3,
  // Sized defaults, because Verilator 5.052 takes an override of 1 for '1
  parameter logic [NumOpnds-1:0] READS = {NumOpnds{1'b1}},
  parameter logic [NumOpnds-1:0][2:0] DEPTH = {NumOpnds{3'd2}},
  parameter logic [NumOpnds-1:0] COPY = {NumOpnds{1'b0}},
  parameter bit MASK = 1'b1,
  parameter int unsigned MASK_DEPTH = 2,
  parameter int unsigned POS_W = 2,
  parameter int unsigned COPY_SOURCES = 2,
  // One operand at most copies, and rows without one carry a single bit
  localparam int unsigned CopyDataW = (COPY != '0) ? GROUP_W : 1,
  localparam int unsigned NumRead = 32'(READS[0]) + 32'(READS[1]) + 32'(READS[2]),
  // Operands travel packed, read operands only, because constant fields on a
  // module boundary cost a buffer per bit in hierarchical synthesis
  localparam int unsigned DataW = (NumRead > 0) ? NumRead * GROUP_W : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Writes at positions counted after this cycle's pop. Rows without
  // operands or mask bits leave those inputs unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [   NumOpnds-1:0] fill_i,
  input logic [   NumOpnds-1:0] clear_i,
  input logic [      POS_W-1:0] fill_pos_i [NumOpnds],
  input logic [      DataW-1:0] fill_data_i,
  // Oldest entries selected for a copy
  input logic [COPY_SOURCES-1:0] copy_from_i[NumOpnds],
  input logic                   mask_i,
  input logic [      POS_W-1:0] mask_pos_i,
  input logic [MASK_STEP_W-1:0] mask_data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                   pop_i,

  output logic [      DataW-1:0] data_o,
  output logic [MASK_STEP_W-1:0] mask_o,
  // The copied word, for the reuse register of the copying operand
  output logic [  CopyDataW-1:0] copy_data_o
);

  if (NumRead == 0) begin : g_no_data
    assign data_o = '0;
  end

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
    if (READS[opnd]) begin : g_field
      localparam int unsigned Depth = 32'(DEPTH[opnd]);
      localparam int unsigned Offset = (opnd > 0 ? 32'(READS[0]) : 0) +
          (opnd > 1 ? 32'(READS[1]) : 0);

      logic [GROUP_W-1:0] data_q[Depth];
      logic [  Depth-1:0] load;
      logic [  Depth-1:0] zero;
      logic [  Depth-1:0] shift;
      logic [  Depth-1:0] hold;

      // Every selected entry holds the same word, so the select need not be
      // one-hot
      if (COPY[opnd]) begin : g_copy
        always_comb begin
          copy_data_o = '0;
          for (int pos = 0; pos < COPY_SOURCES; pos++) begin
            copy_data_o |= copy_from_i[opnd][pos] ? data_q[pos] : '0;
          end
        end
      end

      // One-hot selects per position, so each bit takes a single AND-OR. The
      // top position has nothing above it to take on a pop.
      always_comb begin
        for (int pos = 0; pos < Depth; pos++) begin
          load[pos]  = fill_i[opnd] && 32'(fill_pos_i[opnd]) == pos;
          zero[pos]  = clear_i[opnd] && 32'(fill_pos_i[opnd]) == pos;
          shift[pos] = !load[pos] && !zero[pos] && pop_i && pos + 1 < Depth;
          hold[pos]  = !load[pos] && !zero[pos] && !shift[pos];
        end
      end

      always_ff @(posedge clk_i) begin
        for (int pos = 0; pos < Depth; pos++) begin
          data_q[pos] <= ({GROUP_W{load[pos]}} & fill_data_i[Offset*GROUP_W+:GROUP_W]) |
              ({GROUP_W{shift[pos]}} & data_q[(pos+1)%Depth]) | ({GROUP_W{hold[pos]}} & data_q[pos]);
        end
      end

      assign data_o[Offset*GROUP_W+:GROUP_W] = data_q[0];

      `MVU_ASSERT(FillInQueue, fill_i[opnd] || clear_i[opnd] |-> 32'(fill_pos_i[opnd]) < Depth,
                  clk_i, rst_ni)
      `MVU_ASSERT(FillOrClear, !(fill_i[opnd] && clear_i[opnd]), clk_i, rst_ni)
    end
  end

  if (COPY == '0) begin : g_no_copy
    assign copy_data_o = '0;
  end

  if (MASK) begin : g_mask
    logic [MASK_STEP_W-1:0] mask_q[MASK_DEPTH];

    always_ff @(posedge clk_i) begin
      for (int pos = 0; pos < MASK_DEPTH; pos++) begin
        if (mask_i && 32'(mask_pos_i) == pos) begin
          mask_q[pos] <= mask_data_i;
        end else if (pop_i && pos + 1 < MASK_DEPTH) begin
          mask_q[pos] <= mask_q[(pos+1)%MASK_DEPTH];
        end
      end
    end

    assign mask_o = mask_q[0];

    `MVU_ASSERT(MaskInQueue, mask_i |-> 32'(mask_pos_i) < MASK_DEPTH, clk_i, rst_ni)
  end else begin : g_no_mask
    assign mask_o = '0;
  end

  `MVU_ASSERT_INIT(MaskDepthNonZero, MASK_DEPTH > 0)
  `MVU_ASSERT_INIT(OneCopyingOperand, $countones(COPY) <= 1)

endmodule
