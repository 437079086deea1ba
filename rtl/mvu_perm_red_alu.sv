// Integer reduction step across a group: add, logic, min and max per element
`include "mvu_assert.svh"

module mvu_perm_red_alu
  import mvu_pkg::*;
(
  input  perm_op_e               op_i,
  input  vsew_e                  width_i,
  input  logic     [GROUP_W-1:0] a_i,
  input  logic     [GROUP_W-1:0] b_i,
  output logic     [GROUP_W-1:0] result_o
);

  localparam int unsigned SpacedW = LANE_BYTES * 9;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [    LANE_W-1:0] a;
    logic [    LANE_W-1:0] b;
    logic [   SpacedW-1:0] a_spaced;
    logic [   SpacedW-1:0] b_spaced;
    logic [   SpacedW-1:0] sum_spaced;
    logic [LANE_BYTES-1:0] byte_below;
    logic [LANE_BYTES-1:0] byte_equal;
    logic [LANE_BYTES-1:0] take_a;
    logic [    LANE_W-1:0] result;

    assign a = a_i[LANE_W*lane+:LANE_W];
    assign b = b_i[LANE_W*lane+:LANE_W];

    // One add for every width. A spacer bit above each byte carries into
    // the next byte inside an element and is zero at element boundaries.
    always_comb begin
      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        logic carry_on;
        carry_on = ((byte_index + 1) & ((1 << width_i) - 1)) != 0;
        a_spaced[9*byte_index+:9] = {carry_on, a[8*byte_index+:8]};
        b_spaced[9*byte_index+:9] = {1'b0, b[8*byte_index+:8]};
      end
    end

    assign sum_spaced = a_spaced + b_spaced;

    // Byte compares, combined into one unsigned verdict per element
    always_comb begin
      logic [LANE_BYTES/2-1:0] below16;
      logic [LANE_BYTES/2-1:0] equal16;
      logic [LANE_BYTES/4-1:0] below32;
      logic                    equal_upper32;
      logic                    below64;

      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        byte_below[byte_index] = a[8*byte_index+:8] < b[8*byte_index+:8];
        byte_equal[byte_index] = a[8*byte_index+:8] == b[8*byte_index+:8];
      end
      for (int half = 0; half < LANE_BYTES / 2; half++) begin
        below16[half] = byte_below[2*half+1] || (byte_equal[2*half+1] && byte_below[2*half]);
        equal16[half] = byte_equal[2*half+1] && byte_equal[2*half];
      end
      for (int quarter = 0; quarter < LANE_BYTES / 4; quarter++) begin
        below32[quarter] = below16[2*quarter+1] || (equal16[2*quarter+1] && below16[2*quarter]);
      end
      equal_upper32 = equal16[3] && equal16[2];
      below64 = below32[1] || (equal_upper32 && below32[0]);

      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        logic below;
        logic sign_a;
        logic sign_b;
        int   top;
        unique case (width_i)
          SEW_8:   below = byte_below[byte_index];
          SEW_16:  below = below16[byte_index/2];
          SEW_32:  below = below32[byte_index/4];
          default: below = below64;
        endcase
        top = byte_index | ((1 << width_i) - 1);
        sign_a = a[8*top+7];
        sign_b = b[8*top+7];
        if ((op_i == PERM_REDMIN || op_i == PERM_REDMAX) && sign_a != sign_b) below = sign_a;
        take_a[byte_index] = (op_i == PERM_REDMINU || op_i == PERM_REDMIN) ? below : !below;
      end
    end

    always_comb begin
      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        unique case (op_i)
          PERM_REDAND: result[8*byte_index+:8] = a[8*byte_index+:8] & b[8*byte_index+:8];
          PERM_REDOR: result[8*byte_index+:8] = a[8*byte_index+:8] | b[8*byte_index+:8];
          PERM_REDXOR: result[8*byte_index+:8] = a[8*byte_index+:8] ^ b[8*byte_index+:8];
          PERM_REDMINU, PERM_REDMIN, PERM_REDMAXU, PERM_REDMAX:
          result[8*byte_index+:8] = take_a[byte_index] ? a[8*byte_index+:8] : b[8*byte_index+:8];
          default: result[8*byte_index+:8] = sum_spaced[9*byte_index+:8];
        endcase
      end
    end

    assign result_o[LANE_W*lane+:LANE_W] = result;
  end

endmodule
