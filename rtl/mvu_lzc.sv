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

  // Priority encoder, the highest set bit wins
  always_comb begin
    count_o = CountW'(WIDTH);
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (data_i[bit_index]) begin
        count_o = CountW'(WIDTH - 1 - bit_index);
      end
    end
  end

  assign empty_o = (data_i == '0);

  `MVU_ASSERT_INIT(WidthAtLeastTwo, WIDTH >= 2)

endmodule
