// Integer reduction step across a group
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

  logic compare;
  logic signed_compare;
  logic take_low;

  assign compare = op_i inside {PERM_REDMINU, PERM_REDMIN, PERM_REDMAXU, PERM_REDMAX};
  assign signed_compare = op_i inside {PERM_REDMIN, PERM_REDMAX};
  assign take_low = op_i inside {PERM_REDMINU, PERM_REDMIN};

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [    LANE_W-1:0] a;
    logic [    LANE_W-1:0] b;
    logic [   SpacedW-1:0] a_spaced;
    logic [   SpacedW-1:0] b_spaced;
    logic [   SpacedW-1:0] sum_spaced;
    logic [LANE_BYTES-1:0] take_a;
    logic [    LANE_W-1:0] result;

    assign a = a_i[LANE_W*lane+:LANE_W];
    assign b = b_i[LANE_W*lane+:LANE_W];

    // One spaced add serves every width and the compares. The spacer bit above
    // each byte carries into the next byte inside an element. At an element
    // boundary it stops an add's carry or injects a subtract's +1, and its sum
    // bit is the carry out of the element below.
    always_comb begin
      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        logic carry_on;
        carry_on = ((byte_index + 1) & ((1 << width_i) - 1)) != 0;
        a_spaced[9*byte_index+:9] = {carry_on || compare, a[8*byte_index+:8]};
        b_spaced[9*byte_index+:9] = {
          !carry_on && compare, compare ? ~b[8*byte_index+:8] : b[8*byte_index+:8]
        };
      end
    end

    // The extra low bit is the carry in of a subtract
    logic unused_carry_in;
    assign {sum_spaced, unused_carry_in} = {a_spaced, compare} + {b_spaced, compare};

    // a below b, from the carry of a - b unless the signs differ
    always_comb begin
      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        int   top;
        logic below;
        top   = byte_index | ((1 << width_i) - 1);
        below = !sum_spaced[9*top+8];
        if (signed_compare && a[8*top+7] != b[8*top+7]) below = a[8*top+7];
        take_a[byte_index] = take_low ? below : !below;
      end
    end

    // Other results by table lookup
    always_comb begin
      for (int byte_index = 0; byte_index < LANE_BYTES; byte_index++) begin
        logic [3:0] table_bits;
        unique case (op_i)
          PERM_REDAND: table_bits = 4'b1000;
          PERM_REDOR: table_bits = 4'b1110;
          PERM_REDXOR: table_bits = 4'b0110;
          default: table_bits = take_a[byte_index] ? 4'b1100 : 4'b1010;
        endcase
        for (int bit_index = 8 * byte_index; bit_index < 8 * byte_index + 8; bit_index++) begin
          if (compare || op_i inside {PERM_REDAND, PERM_REDOR, PERM_REDXOR}) begin
            result[bit_index] = a[bit_index] ?
                (b[bit_index] ? table_bits[3] : table_bits[2]) :
                (b[bit_index] ? table_bits[1] : table_bits[0]);
          end else begin
            result[bit_index] = sum_spaced[9*byte_index+bit_index%8];
          end
        end
      end
    end

    assign result_o[LANE_W*lane+:LANE_W] = result;
  end

endmodule
