// Spreading of a narrow source group over a wider destination
`include "mvu_assert.svh"

module mvu_vrf_spread
  import mvu_pkg::*;
#(
  parameter int unsigned MAX_RATIO = 3
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                valid_i,
  input  vsew_e               eew_i,
  input  logic  [        1:0] ratio_i,
  input  logic  [        2:0] part_i,
  input  logic                sext_i,
  input  logic  [GROUP_W-1:0] group_i,
  output logic  [GROUP_W-1:0] spread_o
);

  localparam int unsigned NumSew = 4;
  localparam int unsigned NumRatio = MAX_RATIO + 1;
  localparam logic [3:0] LegalRatios = ~(4'b1110 << MAX_RATIO);

  logic [GROUP_W-1:0] widened[NumSew][NumRatio];

  // Candidates per width and ratio
  for (genvar sew = 0; sew < NumSew; sew++) begin : g_sew
    for (genvar ratio = 1; ratio < NumRatio; ratio++) begin : g_ratio
      if (sew + ratio < NumSew) begin : g_widen
        localparam int unsigned SrcW = 8 << sew;
        localparam int unsigned DstW = SrcW << ratio;
        localparam int unsigned ChunkW = GROUP_W >> ratio;
        localparam int unsigned NumElems = ChunkW / SrcW;

        logic [ ratio-1:0] part;
        logic [ChunkW-1:0] chunk;

        assign part  = part_i[ratio-1:0];
        assign chunk = group_i[ChunkW*part+:ChunkW];

        for (genvar elem = 0; elem < NumElems; elem++) begin : g_elem
          logic fill;
          assign fill = sext_i & chunk[elem*SrcW+SrcW-1];
          assign widened[sew][ratio][elem*DstW+:DstW] = {
            {(DstW - SrcW) {fill}}, chunk[elem*SrcW+:SrcW]
          };
        end
      end else begin : g_illegal
        assign widened[sew][ratio] = '0;
      end
    end
  end

  always_comb begin
    spread_o = group_i;
    for (int sew = 0; sew < NumSew; sew++) begin
      for (int ratio = 1; ratio < NumRatio; ratio++) begin
        if (sew + ratio < NumSew && eew_i == vsew_e'(sew) && 32'(ratio_i) == ratio) begin
          spread_o = widened[sew][ratio];
        end
      end
    end
  end

  `MVU_ASSERT_INIT(RatioInRange, MAX_RATIO >= 1 && MAX_RATIO <= 3)
  `MVU_ASSERT(SpreadRatioInRow, valid_i |-> LegalRatios[ratio_i], clk_i, rst_ni)
  `MVU_ASSERT(SpreadWidthLegal, valid_i && ratio_i != 2'd0 |-> 3'(eew_i) + 3'(ratio_i) <= 3'd3,
              clk_i, rst_ni)
  `MVU_ASSERT(SpreadPartInRange, valid_i |-> 4'(part_i) < (4'd1 << ratio_i), clk_i, rst_ni)

endmodule
