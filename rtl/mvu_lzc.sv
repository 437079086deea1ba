// Leading-zero counter built as a tree of halves
`include "mvu_assert.svh"

module mvu_lzc #(
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned CountW = $clog2(WIDTH + 1)
) (
    input  logic [ WIDTH-1:0] data_i,
    output logic [CountW-1:0] count_o,
    output logic              empty_o
);

  if (WIDTH == 1) begin : g_leaf
    assign count_o = CountW'(!data_i[0]);
    assign empty_o = !data_i[0];
  end else begin : g_split
    localparam int unsigned HighW = 1 << ($clog2(WIDTH) - 1);
    localparam int unsigned LowW = WIDTH - HighW;
    localparam int unsigned HighCountW = $clog2(HighW + 1);
    localparam int unsigned LowCountW = $clog2(LowW + 1);

    logic [HighCountW-1:0] high_count;
    logic [ LowCountW-1:0] low_count;
    logic high_empty, low_empty;

    mvu_lzc #(
        .WIDTH(HighW)
    ) u_high (
        .data_i (data_i[WIDTH-1-:HighW]),
        .count_o(high_count),
        .empty_o(high_empty)
    );

    mvu_lzc #(
        .WIDTH(LowW)
    ) u_low (
        .data_i (data_i[LowW-1:0]),
        .count_o(low_count),
        .empty_o(low_empty)
    );

    // An empty high half counts HighW zeros because its width is a power of two
    assign count_o = high_empty ? CountW'(HighW) + CountW'(low_count) : CountW'(high_count);
    assign empty_o = high_empty && low_empty;
  end

  `MVU_ASSERT_INIT(WidthNonZero, WIDTH >= 1)

endmodule
