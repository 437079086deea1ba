// Operand queues of one requester, one per operand it reads plus the mask bits,
// with the head at position 0. Each operand writes its own position in the
// cycle after its bank read, and a pop moves every position down by one, so the
// outputs need no select.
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
  // One copying operand at most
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
  // Entries selected for a copy
  input logic [COPY_SOURCES-1:0] copy_from_i[NumOpnds],
  input logic                   mask_i,
  input logic [      POS_W-1:0] mask_pos_i,
  input logic [MASK_STEP_W-1:0] mask_data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                   pop_i,

  output logic [      DataW-1:0] data_o,
  output logic [MASK_STEP_W-1:0] mask_o,
  // Copied word, to reuse register
  output logic [  CopyDataW-1:0] copy_data_o
);

  // The head entries are the output registers themselves. A head held in a
  // register of its own would leave the port as an alias of it, and
  // synthesis puts a buffer on every bit of such a port. A row without
  // operands leaves the next head unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DataW-1:0] data_d;
  /* verilator lint_on UNUSEDSIGNAL */

  if (NumRead == 0) begin : g_no_data
    assign data_d = '0;
    assign data_o = '0;
  end else begin : g_data
    always_ff @(posedge clk_i) begin
      data_o <= data_d;
    end
  end

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
    if (READS[opnd]) begin : g_field
      localparam int unsigned Depth = 32'(DEPTH[opnd]);
      localparam int unsigned Offset = (opnd > 0 ? 32'(READS[0]) : 0) +
          (opnd > 1 ? 32'(READS[1]) : 0);

      logic [GROUP_W-1:0] next  [  Depth];
      logic [GROUP_W-1:0] tail_q[Depth-1];
      logic [  Depth-1:0] load;
      logic [  Depth-1:0] zero;
      logic [  Depth-1:0] shift;
      logic [  Depth-1:0] hold;

      // Every selected entry holds the same word, so the select need not be
      // one-hot.
      if (COPY[opnd]) begin : g_copy
        always_comb begin
          copy_data_o = copy_from_i[opnd][0] ? data_o[Offset*GROUP_W+:GROUP_W] : '0;
          for (int pos = 1; pos < COPY_SOURCES; pos++) begin
            copy_data_o |= copy_from_i[opnd][pos] ? tail_q[pos-1] : '0;
          end
        end
      end

      // One-hot selects per position, one AND-OR per bit. The head is read
      // straight from the port because any other name for it would again make
      // the port an alias.
      always_comb begin
        for (int pos = 0; pos < Depth; pos++) begin
          load[pos]  = fill_i[opnd] && 32'(fill_pos_i[opnd]) == pos;
          zero[pos]  = clear_i[opnd] && 32'(fill_pos_i[opnd]) == pos;
          shift[pos] = !load[pos] && !zero[pos] && pop_i && pos + 1 < Depth;
          hold[pos]  = !load[pos] && !zero[pos] && !shift[pos];
        end
        next[0] = ({GROUP_W{load[0]}} & fill_data_i[Offset*GROUP_W+:GROUP_W]) |
            ({GROUP_W{shift[0]}} & tail_q[0]) |
            ({GROUP_W{hold[0]}} & data_o[Offset*GROUP_W+:GROUP_W]);
        for (int pos = 1; pos < Depth; pos++) begin
          next[pos] = ({GROUP_W{load[pos]}} & fill_data_i[Offset*GROUP_W+:GROUP_W]) |
              ({GROUP_W{shift[pos]}} & tail_q[pos%(Depth-1)]) | ({GROUP_W{hold[pos]}} & tail_q[pos-1]);
        end
      end

      always_ff @(posedge clk_i) begin
        for (int pos = 1; pos < Depth; pos++) begin
          tail_q[pos-1] <= next[pos];
        end
      end

      assign data_d[Offset*GROUP_W+:GROUP_W] = next[0];

      `MVU_ASSERT(FillInQueue, fill_i[opnd] || clear_i[opnd] |-> 32'(fill_pos_i[opnd]) < Depth,
                  clk_i, rst_ni)
      `MVU_ASSERT(FillOrClear, !(fill_i[opnd] && clear_i[opnd]), clk_i, rst_ni)
    end
  end

  if (COPY == '0) begin : g_no_copy
    assign copy_data_o = '0;
  end

  if (MASK) begin : g_mask
    logic [MASK_STEP_W-1:0] mask_next  [  MASK_DEPTH];
    logic [MASK_STEP_W-1:0] mask_tail_q[MASK_DEPTH-1];

    always_comb begin
      for (int pos = 0; pos < MASK_DEPTH; pos++) begin
        if (mask_i && 32'(mask_pos_i) == pos) begin
          mask_next[pos] = mask_data_i;
        end else if (pop_i && pos + 1 < MASK_DEPTH) begin
          mask_next[pos] = mask_tail_q[pos%(MASK_DEPTH-1)];
        end else if (pos == 0) begin
          mask_next[pos] = mask_o;
        end else begin
          mask_next[pos] = mask_tail_q[(pos+MASK_DEPTH-2)%(MASK_DEPTH-1)];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      mask_o <= mask_next[0];
      for (int pos = 1; pos < MASK_DEPTH; pos++) begin
        mask_tail_q[pos-1] <= mask_next[pos];
      end
    end

    `MVU_ASSERT(MaskInQueue, mask_i |-> 32'(mask_pos_i) < MASK_DEPTH, clk_i, rst_ni)
  end else begin : g_no_mask
    assign mask_o = '0;
  end

  `MVU_ASSERT_INIT(MaskDepthLegal, MASK_DEPTH >= 2)
  `MVU_ASSERT_INIT(OneCopyingOperand, $countones(COPY) <= 1)

endmodule
