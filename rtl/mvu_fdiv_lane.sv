// FP divide lane with slices of 64, 32, 16 and 16 bits and one iterator
`include "mvu_assert.svh"

module mvu_fdiv_lane
  import mvu_pkg::*;
  import mvu_fdiv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic s1_load_i,
  input logic s2_load_i,
  input logic s3_load_i,
  input cfg_t cfg0_i,
  input cfg_t cfg1_i,
  input cfg_t cfg2_i,

  input  logic [LANE_W-1:0] a_i,
  input  logic [LANE_W-1:0] b_i,
  input  logic              iter_start_i,
  output logic              iter_done_o,

  output logic [LANE_W-1:0] result_o[4],
  output logic [       4:0] flags_o [4]
);

  localparam int unsigned NumSlices = 4;

  elem_t iter_result[NumSlices];

  mvu_fdiv_iter u_iter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (iter_start_i),
      .cfg_i   (cfg0_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .done_o  (iter_done_o),
      .result_o(iter_result)
  );

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    localparam int unsigned SliceW = (slice == 0) ? 64 : ((slice == 1) ? 32 : 16);

    logic [SliceW-1:0] a_slice;
    logic [SliceW-1:0] b_slice;
    logic [LANE_W-1:0] width_mask;
    logic [SliceW-1:0] slice_result;

    // Slice element at datapath width
    assign width_mask = ~64'd0 >> (64 - sew_bits(cfg0_i.width));
    assign a_slice = SliceW'((a_i >> (sew_bits(cfg0_i.width) * slice)) & width_mask);
    assign b_slice = SliceW'((b_i >> (sew_bits(cfg0_i.width) * slice)) & width_mask);

    mvu_fdiv_elem #(
        .MAX_W(SliceW)
    ) u_elem (
        .clk_i    (clk_i),
        .s1_load_i(s1_load_i),
        .s2_load_i(s2_load_i),
        .s3_load_i(s3_load_i),
        .cfg0_i   (cfg0_i),
        .cfg1_i   (cfg1_i),
        .cfg2_i   (cfg2_i),
        .a_i      (a_slice),
        .b_i      (b_slice),
        .div_i    (iter_result[slice]),
        .result_o (slice_result),
        .flags_o  (flags_o[slice])
    );

    assign result_o[slice] = LANE_W'(slice_result);
  end

endmodule
