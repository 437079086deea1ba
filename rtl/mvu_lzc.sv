// Leading-zero counter; all-zero input gives WIDTH and sets empty_o
`include "mvu_assert.svh"

module mvu_lzc #(
  parameter int unsigned WIDTH = 64,
  localparam int unsigned CountW = $clog2(WIDTH + 1)
) (
  input  logic [ WIDTH-1:0] data_i,
  output logic [CountW-1:0] count_o,
  output logic              empty_o
);

  localparam int unsigned Levels = $clog2(WIDTH);
  localparam int unsigned Padded = 1 << Levels;

  logic [Padded-1:0] padded;
  assign padded = {data_i, {(Padded - WIDTH) {1'b1}}};

  // Tree of (valid, count) pairs, leaves first
  logic [Padded-1:0] valid_level[Levels+1];
  logic [Levels-1:0] count_level[Levels+1][Padded];

  for (genvar leaf = 0; leaf < Padded; leaf++) begin : g_leaf
    assign valid_level[0][leaf] = padded[Padded-1-leaf];
    assign count_level[0][leaf] = '0;
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_level
    for (genvar node = 0; node < (Padded >> level); node++) begin : g_node
      logic left_valid, right_valid;
      assign left_valid = valid_level[level-1][2*node];
      assign right_valid = valid_level[level-1][2*node+1];
      assign valid_level[level][node] = left_valid || right_valid;
      logic [Levels-1:0] right_count;
      assign right_count = count_level[level-1][2*node+1] | (Levels'(1) << (level - 1));
      assign count_level[level][node] = left_valid ? count_level[level-1][2*node] : right_count;
    end
    for (genvar unused = (Padded >> level); unused < Padded; unused++) begin : g_pad
      assign valid_level[level][unused] = 1'b0;
      assign count_level[level][unused] = '0;
    end
  end

  assign empty_o = (data_i == '0);
  assign count_o = empty_o ? CountW'(WIDTH) : CountW'(count_level[Levels][0]);

  `MVU_ASSERT_INIT(WidthAtLeastTwo, WIDTH >= 2)

endmodule
