// One 64-bit lane of the multiplier, in three pipeline stages that never
// stall. The first places the addend and reduces the Booth rows to two, the
// second adds them per region, and the third picks the low or high half of
// each product or rounds and saturates the vsmul result.
`include "mvu_assert.svh"

module mvu_imul_lane
  import mvu_pkg::*;
(
  input  logic                   clk_i,
  // Tree stage
  input  vsew_e                  width_i,
  input  logic  [    LANE_W-1:0] multiplicand_i,
  input  logic                   multiplicand_signed_i,
  input  logic  [    LANE_W-1:0] multiplier_i,
  input  logic                   multiplier_signed_i,
  input  logic  [    LANE_W-1:0] addend_i,
  input  logic                   use_addend_i,
  input  logic                   invert_i,
  // Add stage
  input  vsew_e                  add_width_i,
  // Result stage
  input  vsew_e                  out_width_i,
  input  logic  [           1:0] out_select_i,
  input  logic                   out_invert_i,
  input  vxrm_e                  vxrm_i,
  output logic  [    LANE_W-1:0] result_o,
  output logic  [LANE_BYTES-1:0] sat_o
);

  localparam int unsigned ProdW = 2 * LANE_W;
  localparam int unsigned NumWidths = 4;
  localparam int unsigned ChunkW = 16;
  localparam int unsigned NumChunks = ProdW / ChunkW;
  localparam int unsigned AddW = ProdW + NumChunks;
  localparam int unsigned IncW = LANE_W + LANE_BYTES + 1;

  localparam logic [1:0] SelectLow = 2'd0;
  localparam logic [1:0] SelectHigh = 2'd1;

  function automatic logic [LANE_BYTES-1:0] element_pick(input logic [LANE_BYTES-1:0] per_byte,
                                                         input vsew_e width);
    unique case (width)
      SEW_8:   return per_byte;
      SEW_16:  return {4'b0, per_byte[7], per_byte[5], per_byte[3], per_byte[1]};
      SEW_32:  return {6'b0, per_byte[7], per_byte[3]};
      default: return {7'b0, per_byte[7]};
    endcase
  endfunction

  function automatic logic [LANE_BYTES-1:0] element_spread(input logic [LANE_BYTES-1:0] per_elem,
                                                           input vsew_e width);
    unique case (width)
      SEW_8:   return per_elem;
      SEW_16:  return {{2{per_elem[3]}}, {2{per_elem[2]}}, {2{per_elem[1]}}, {2{per_elem[0]}}};
      SEW_32:  return {{4{per_elem[1]}}, {4{per_elem[0]}}};
      default: return {8{per_elem[0]}};
    endcase
  endfunction

  // Addend in the low half of each region. The bits above never reach a result.
  logic [LANE_W-1:0] addend;
  logic [ ProdW-1:0] placed_by_width[NumWidths];
  logic [ ProdW-1:0] placed;

  assign addend = use_addend_i ? (invert_i ? ~addend_i : addend_i) : '0;

  for (genvar wi = 0; wi < NumWidths; wi++) begin : g_place
    localparam int unsigned ElemW = 8 << wi;
    for (genvar elem = 0; elem < LANE_W / ElemW; elem++) begin : g_elem
      assign placed_by_width[wi][2*ElemW*elem+:ElemW] = addend[ElemW*elem+:ElemW];
      assign placed_by_width[wi][2*ElemW*elem+ElemW+:ElemW] = '0;
    end
  end

  assign placed = placed_by_width[width_i];

  logic [ProdW-1:0] tree_sum;
  logic [ProdW-1:0] tree_carry;

  mvu_imul_tree u_tree (
      .width_i              (width_i),
      .multiplicand_i       (multiplicand_i),
      .multiplicand_signed_i(multiplicand_signed_i),
      .multiplier_i         (multiplier_i),
      .multiplier_signed_i  (multiplier_signed_i),
      .addend_i             (placed),
      .sum_o                (tree_sum),
      .carry_o              (tree_carry)
  );

  logic [ProdW-1:0] sum_q;
  logic [ProdW-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    sum_q   <= tree_sum;
    carry_q <= tree_carry;
  end

  // Region adder
  // A guard bit below every 16-bit chunk passes the carry inside a region,
  // as (1, 0), and stops it at a region start, as (0, 0).
  logic [ProdW-1:0] product;

  always_comb begin
    logic [AddW-1:0] x_ext;
    logic [AddW-1:0] y_ext;
    logic [AddW-1:0] total;
    for (int chunk = 0; chunk < NumChunks; chunk++) begin
      logic start;
      unique case (add_width_i)
        SEW_8:   start = 1'b1;
        SEW_16:  start = (chunk % 2) == 0;
        SEW_32:  start = (chunk % 4) == 0;
        default: start = (chunk == 0);
      endcase
      x_ext[(ChunkW+1)*chunk] = !start;
      y_ext[(ChunkW+1)*chunk] = 1'b0;
      x_ext[(ChunkW+1)*chunk+1+:ChunkW] = sum_q[ChunkW*chunk+:ChunkW];
      y_ext[(ChunkW+1)*chunk+1+:ChunkW] = carry_q[ChunkW*chunk+:ChunkW];
    end
    total = x_ext + y_ext;
    for (int chunk = 0; chunk < NumChunks; chunk++) begin
      product[ChunkW*chunk+:ChunkW] = total[(ChunkW+1)*chunk+1+:ChunkW];
    end
  end

  logic [ProdW-1:0] product_q;

  always_ff @(posedge clk_i) begin
    product_q <= product;
  end

  // Result fields at each width
  logic [    LANE_W-1:0] low_by_width   [NumWidths];
  logic [    LANE_W-1:0] high_by_width  [NumWidths];
  logic [    LANE_W-1:0] scaled_by_width[NumWidths];
  logic [LANE_BYTES-1:0] top_by_width   [NumWidths];
  logic [LANE_BYTES-1:0] round_by_width [NumWidths];
  logic [LANE_BYTES-1:0] sticky_by_width[NumWidths];

  for (genvar wi = 0; wi < NumWidths; wi++) begin : g_field
    localparam int unsigned ElemW = 8 << wi;
    localparam int unsigned NumElems = LANE_W / ElemW;
    for (genvar elem = 0; elem < NumElems; elem++) begin : g_elem
      localparam int unsigned Base = 2 * ElemW * elem;
      assign low_by_width[wi][ElemW*elem+:ElemW] = product_q[Base+:ElemW];
      assign high_by_width[wi][ElemW*elem+:ElemW] = product_q[Base+ElemW+:ElemW];
      assign scaled_by_width[wi][ElemW*elem+:ElemW] = product_q[Base+ElemW-1+:ElemW];
      assign top_by_width[wi][elem] = product_q[Base+2*ElemW-1];
      assign round_by_width[wi][elem] = product_q[Base+ElemW-2];
      assign sticky_by_width[wi][elem] = |product_q[Base+:ElemW-2];
    end
    if (NumElems < LANE_BYTES) begin : g_pad
      assign top_by_width[wi][LANE_BYTES-1:NumElems] = '0;
      assign round_by_width[wi][LANE_BYTES-1:NumElems] = '0;
      assign sticky_by_width[wi][LANE_BYTES-1:NumElems] = '0;
    end
  end

  // vsmul rounding and saturation
  // The product is shifted right by w - 1. Its top bit stays outside the
  // w-bit field, and only -2^(w-1) squared leaves it different from the
  // field's sign.
  logic [    LANE_W-1:0] scaled;
  logic [LANE_BYTES-1:0] scaled_sat;

  always_comb begin
    logic [LANE_W-1:0] field;
    logic [LANE_BYTES-1:0] first;
    logic [LANE_BYTES-1:0] low_bit;
    logic [LANE_BYTES-1:0] round;
    logic [LANE_BYTES-1:0] sticky;
    logic [LANE_BYTES-1:0] top;
    logic [LANE_BYTES-1:0] increment;
    logic [LANE_BYTES-1:0] byte_increment;
    logic [LANE_BYTES-1:0] byte_carry;
    logic [LANE_BYTES-1:0] field_sign;
    logic [LANE_BYTES-1:0] exact_sign;
    logic [LANE_BYTES-1:0] byte_sat;
    logic [LANE_BYTES-1:0] byte_negative;
    logic [LANE_BYTES-1:0] byte_top;
    logic [IncW-1:0] inc_x;
    logic [IncW-1:0] inc_y;
    logic [IncW-1:0] inc_sum;
    logic [LANE_W-1:0] rounded;

    field = scaled_by_width[out_width_i];
    round = round_by_width[out_width_i];
    sticky = sticky_by_width[out_width_i];
    top = top_by_width[out_width_i];

    for (int k = 0; k < LANE_BYTES; k++) begin
      first[k]   = (3'(k) & ~(3'b111 << out_width_i)) == 3'd0;
      low_bit[k] = field[8*k];
    end
    unique case (out_width_i)
      SEW_8:   low_bit = low_bit;
      SEW_16:  low_bit = {4'b0, low_bit[6], low_bit[4], low_bit[2], low_bit[0]};
      SEW_32:  low_bit = {6'b0, low_bit[4], low_bit[0]};
      default: low_bit = {7'b0, low_bit[0]};
    endcase

    unique case (vxrm_i)
      VXRM_RNU: increment = round;
      VXRM_RNE: increment = round & (sticky | low_bit);
      VXRM_RDN: increment = '0;
      default:  increment = ~low_bit & (round | sticky);
    endcase

    byte_increment = element_spread(increment, out_width_i);
    for (int k = 0; k < LANE_BYTES; k++) begin
      inc_x[9*k] = first[k] ? byte_increment[k] : 1'b1;
      inc_y[9*k] = first[k] ? byte_increment[k] : 1'b0;
      inc_x[9*k+1+:8] = field[8*k+:8];
      inc_y[9*k+1+:8] = '0;
    end
    inc_x[IncW-1] = 1'b0;
    inc_y[IncW-1] = 1'b0;
    inc_sum = inc_x + inc_y;
    for (int k = 0; k < LANE_BYTES; k++) begin
      rounded[8*k+:8] = inc_sum[9*k+1+:8];
      byte_carry[k]   = inc_sum[9*(k+1)];
      field_sign[k]   = rounded[8*k+7];
    end

    exact_sign = top ^ element_pick(byte_carry, out_width_i);
    scaled_sat = exact_sign ^ element_pick(field_sign, out_width_i);
    byte_sat = element_spread(scaled_sat, out_width_i);
    byte_negative = element_spread(exact_sign, out_width_i);
    byte_top = {first[0], first[LANE_BYTES-1:1]};

    scaled = rounded;
    for (int k = 0; k < LANE_BYTES; k++) begin
      if (byte_sat[k]) begin
        scaled[8*k+:8] = {8{!byte_negative[k]}};
        if (byte_top[k]) begin
          scaled[8*k+7] = byte_negative[k];
        end
      end
    end
  end

  always_comb begin
    sat_o = '0;
    unique case (out_select_i)
      SelectLow:  result_o = out_invert_i ? ~low_by_width[out_width_i] : low_by_width[out_width_i];
      SelectHigh: result_o = high_by_width[out_width_i];
      default: begin
        result_o = scaled;
        sat_o = scaled_sat;
      end
    endcase
  end

endmodule
