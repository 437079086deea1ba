// One 64-bit lane of the integer ALU at a run-time element width. The first
// stage holds the adder, compares, shifters and logic ops, and its results
// are final for everything but fixed point. For fixed point a second stage
// behind a register loaded with load_i adds the vxrm rounding increment and
// saturates or clips, so no carry chain follows another within a cycle.
`include "mvu_assert.svh"

module mvu_ialu_lane
  import mvu_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      load_i,
  input  ialu_op_e                  op_i,
  input  vsew_e                     width_i,
  input  logic                      use_carry_i,
  input  logic     [    LANE_W-1:0] a_i,
  input  logic     [    LANE_W-1:0] b_i,
  input  logic     [LANE_BYTES-1:0] v0_i,
  input  ialu_op_e                  late_op_i,
  input  vsew_e                     late_width_i,
  input  vxrm_e                     vxrm_i,
  output logic     [    LANE_W-1:0] early_result_o,
  output logic     [LANE_BYTES-1:0] flag_o,
  output logic     [  LANE_W/2-1:0] early_narrow_o,
  output logic     [    LANE_W-1:0] result_o,
  output logic     [  LANE_W/2-1:0] narrow_o,
  output logic     [LANE_BYTES-1:0] sat_o
);

  localparam int unsigned NumWidths = 4;
  localparam int unsigned SumW = LANE_W + LANE_BYTES + 1;

  // Element bits from top bytes
  function automatic logic [LANE_BYTES-1:0] element_pick(input logic [LANE_BYTES-1:0] per_byte,
                                                         input vsew_e width);
    unique case (width)
      SEW_8:   return per_byte;
      SEW_16:  return {4'b0, per_byte[7], per_byte[5], per_byte[3], per_byte[1]};
      SEW_32:  return {6'b0, per_byte[7], per_byte[3]};
      default: return {7'b0, per_byte[7]};
    endcase
  endfunction

  function automatic logic [LANE_BYTES-1:0] element_pick_low(input logic [LANE_BYTES-1:0] per_byte,
                                                             input vsew_e width);
    unique case (width)
      SEW_8:   return per_byte;
      SEW_16:  return {4'b0, per_byte[6], per_byte[4], per_byte[2], per_byte[0]};
      SEW_32:  return {6'b0, per_byte[4], per_byte[0]};
      default: return {7'b0, per_byte[0]};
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

  // Narrowing keeps the low half of every element. The top byte of the lane
  // is an upper half at every width, so it is never read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LANE_W/2-1:0] narrow_halves(input logic [LANE_W-1:0] value,
                                                        input vsew_e width);
    unique case (width)
      SEW_16:  return {value[55:48], value[39:32], value[23:16], value[7:0]};
      SEW_32:  return {value[47:32], value[15:0]};
      SEW_64:  return value[31:0];
      default: return '0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [LANE_BYTES-1:0] first_bytes(input vsew_e width);
    logic [LANE_BYTES-1:0] first;
    for (int k = 0; k < LANE_BYTES; k++) begin
      first[k] = (3'(k) & ~(3'b111 << width)) == 3'd0;
    end
    return first;
  endfunction

  // Operation classes
  logic subtract;
  logic reverse;
  logic arithmetic_shift;
  logic signed_fixed;

  always_comb begin
    unique case (op_i)
      IALU_SUB, IALU_RSUB, IALU_SBC, IALU_MSBC, IALU_WSUBU, IALU_WSUB, IALU_MSEQ, IALU_MSNE,
      IALU_MSLTU, IALU_MSLT, IALU_MSLEU, IALU_MSLE, IALU_MSGTU, IALU_MSGT, IALU_MINU, IALU_MIN,
      IALU_MAXU, IALU_MAX, IALU_SSUBU, IALU_SSUB, IALU_ASUBU, IALU_ASUB:
      subtract = 1'b1;
      default: subtract = 1'b0;
    endcase
    reverse = (op_i == IALU_RSUB);
    arithmetic_shift = op_i inside {IALU_SRA, IALU_NSRA, IALU_SSRA, IALU_NCLIP};
    signed_fixed = op_i inside {IALU_SADD, IALU_SSUB, IALU_AADD, IALU_ASUB};
  end

  // Element boundaries at byte granularity
  logic [LANE_BYTES-1:0] byte_first;
  logic [LANE_BYTES-1:0] byte_v0;

  always_comb begin
    byte_first = first_bytes(width_i);
    byte_v0 = element_spread(v0_i, width_i);
  end

  // Segmented adder
  // A guard bit sits below every byte. At an element boundary both operands
  // carry the element's carry-in there, which starts a fresh carry and leaves
  // the carry-out of the element below in the sum bit. Inside an element the
  // guard is (1, 0), which passes the carry through.
  logic [LANE_W-1:0] add_x;
  logic [LANE_W-1:0] add_y;
  logic [SumW-1:0] x_ext;
  logic [SumW-1:0] y_ext;
  logic [SumW-1:0] sum_ext;
  logic [LANE_W-1:0] sum;
  logic [LANE_BYTES-1:0] byte_carry;

  always_comb begin
    add_x = reverse ? a_i : b_i;
    add_y = reverse ? b_i : a_i;
    if (subtract) begin
      add_y = ~add_y;
    end

    for (int k = 0; k < LANE_BYTES; k++) begin
      logic carry_in;
      carry_in = subtract ^ (use_carry_i & byte_v0[k]);
      x_ext[9*k] = byte_first[k] ? carry_in : 1'b1;
      y_ext[9*k] = byte_first[k] ? carry_in : 1'b0;
      x_ext[9*k+1+:8] = add_x[8*k+:8];
      y_ext[9*k+1+:8] = add_y[8*k+:8];
    end
    x_ext[SumW-1] = 1'b0;
    y_ext[SumW-1] = 1'b0;

    sum_ext = x_ext + y_ext;

    for (int k = 0; k < LANE_BYTES; k++) begin
      sum[8*k+:8]   = sum_ext[9*k+1+:8];
      byte_carry[k] = sum_ext[9*(k+1)];
    end
  end

  // Compares at element top bytes
  logic [LANE_BYTES-1:0] byte_equal;
  logic [LANE_BYTES-1:0] byte_less_unsigned;
  logic [LANE_BYTES-1:0] byte_less_signed;

  always_comb begin
    logic equal_run;
    equal_run = 1'b1;
    for (int k = 0; k < LANE_BYTES; k++) begin
      if (byte_first[k]) begin
        equal_run = 1'b1;
      end
      equal_run = equal_run && (a_i[8*k+:8] == b_i[8*k+:8]);
      byte_equal[k] = equal_run;
      byte_less_unsigned[k] = !byte_carry[k];
      byte_less_signed[k] = byte_less_unsigned[k] ^ a_i[8*k+7] ^ b_i[8*k+7];
    end
  end

  logic [LANE_BYTES-1:0] elem_valid;
  logic [LANE_BYTES-1:0] elem_equal;
  logic [LANE_BYTES-1:0] elem_less_unsigned;
  logic [LANE_BYTES-1:0] elem_less_signed;
  logic [LANE_BYTES-1:0] elem_carry;
  logic [LANE_BYTES-1:0] elem_take_a;
  logic [LANE_BYTES-1:0] flag;

  always_comb begin
    elem_valid = element_pick('1, width_i);
    elem_equal = element_pick(byte_equal, width_i);
    elem_less_unsigned = element_pick(byte_less_unsigned, width_i);
    elem_less_signed = element_pick(byte_less_signed, width_i);
    elem_carry = element_pick(byte_carry, width_i);

    unique case (op_i)
      IALU_MSEQ:  flag = elem_equal;
      IALU_MSNE:  flag = ~elem_equal;
      IALU_MSLTU: flag = elem_less_unsigned;
      IALU_MSLT:  flag = elem_less_signed;
      IALU_MSLEU: flag = elem_less_unsigned | elem_equal;
      IALU_MSLE:  flag = elem_less_signed | elem_equal;
      IALU_MSGTU: flag = ~(elem_less_unsigned | elem_equal);
      IALU_MSGT:  flag = ~(elem_less_signed | elem_equal);
      IALU_MADC:  flag = elem_carry;
      IALU_MSBC:  flag = ~elem_carry;
      default:    flag = '0;
    endcase
    flag &= elem_valid;

    unique case (op_i)
      IALU_MINU: elem_take_a = ~elem_less_unsigned;
      IALU_MIN:  elem_take_a = ~elem_less_signed;
      IALU_MAXU: elem_take_a = elem_less_unsigned;
      IALU_MAX:  elem_take_a = elem_less_signed;
      default:   elem_take_a = v0_i;
    endcase
  end

  // Saturating and averaging add
  // The sign of the exact sum, one bit above the element, is rebuilt from the
  // operand tops and the carry. Averaging keeps that bit and drops bit 0,
  // which becomes the round bit.
  logic [LANE_BYTES-1:0] elem_overflow;
  logic [LANE_BYTES-1:0] elem_saturate_low;
  logic [LANE_BYTES-1:0] elem_average_round;
  logic [    LANE_W-1:0] average;

  always_comb begin
    logic [LANE_BYTES-1:0] x_top;
    logic [LANE_BYTES-1:0] y_top;
    logic [LANE_BYTES-1:0] sum_top;
    logic [LANE_BYTES-1:0] exact_top;
    logic [LANE_BYTES-1:0] sum_low;

    for (int k = 0; k < LANE_BYTES; k++) begin
      x_top[k] = add_x[8*k+7];
      y_top[k] = add_y[8*k+7];
      sum_top[k] = sum[8*k+7];
      sum_low[k] = sum[8*k];
      exact_top[k] = (signed_fixed ? x_top[k] ^ y_top[k] : subtract) ^ byte_carry[k];
    end

    unique case (op_i)
      IALU_SADDU: elem_overflow = elem_carry;
      IALU_SSUBU: elem_overflow = ~elem_carry;
      IALU_SADD, IALU_SSUB:
      elem_overflow = element_pick(~(x_top ^ y_top) & (x_top ^ sum_top), width_i);
      default: elem_overflow = '0;
    endcase
    elem_saturate_low = (op_i == IALU_SSUBU) ?
        '1 : (signed_fixed ? element_pick(x_top, width_i) : '0);
    elem_saturate_low &= elem_valid;
    elem_overflow &= elem_valid;

    average = sum >> 1;
    for (int k = 0; k < LANE_BYTES; k++) begin
      if (byte_first[(k+1)%LANE_BYTES] || k == LANE_BYTES - 1) begin
        average[8*k+7] = exact_top[k];
      end
    end
    elem_average_round = element_pick_low(sum_low, width_i) & elem_valid;
  end

  // Shifters per element width
  logic [    LANE_W-1:0] shift_left  [NumWidths];
  logic [    LANE_W-1:0] shift_right [NumWidths];
  logic [LANE_BYTES-1:0] shift_round [NumWidths];
  logic [LANE_BYTES-1:0] shift_sticky[NumWidths];

  for (genvar width = 0; width < NumWidths; width++) begin : g_shift
    localparam int unsigned ElemW = 8 << width;
    localparam int unsigned AmountW = $clog2(ElemW);
    localparam int unsigned NumElems = LANE_W / ElemW;

    logic [    LANE_W-1:0] left;
    logic [    LANE_W-1:0] right;
    logic [LANE_BYTES-1:0] round;
    logic [LANE_BYTES-1:0] sticky;

    for (genvar elem = 0; elem < NumElems; elem++) begin : g_elem
      logic [  ElemW-1:0] value;
      logic [AmountW-1:0] amount;
      logic [  ElemW-1:0] dropped;

      assign value = b_i[elem*ElemW+:ElemW];
      assign amount = a_i[elem*ElemW+:AmountW];
      assign left[elem*ElemW+:ElemW] = value << amount;
      assign right[elem*ElemW+:ElemW] = arithmetic_shift ? ElemW'($signed(
          value
      ) >>> amount) : value >> amount;
      assign dropped = ~({ElemW{1'b1}} << amount);
      assign round[elem] = |(value & dropped & ~(dropped >> 1));
      assign sticky[elem] = |(value & (dropped >> 1));
    end

    if (NumElems < LANE_BYTES) begin : g_pad
      assign round[LANE_BYTES-1:NumElems]  = '0;
      assign sticky[LANE_BYTES-1:NumElems] = '0;
    end

    assign shift_left[width]   = left;
    assign shift_right[width]  = right;
    assign shift_round[width]  = round;
    assign shift_sticky[width] = sticky;
  end

  // First-stage result
  logic [LANE_BYTES-1:0] byte_take_a;
  logic [    LANE_W-1:0] bit_take_a;
  logic [    LANE_W-1:0] early;
  logic [LANE_BYTES-1:0] early_round;
  logic [LANE_BYTES-1:0] early_sticky;

  always_comb begin
    byte_take_a = element_spread(elem_take_a, width_i);
    for (int k = 0; k < LANE_BYTES; k++) begin
      bit_take_a[8*k+:8] = {8{byte_take_a[k]}};
    end

    unique case (op_i)
      IALU_ADD, IALU_SUB, IALU_RSUB, IALU_ADC, IALU_SBC, IALU_WADDU, IALU_WADD, IALU_WSUBU,
      IALU_WSUB, IALU_SADDU, IALU_SADD, IALU_SSUBU, IALU_SSUB:
      early = sum;
      IALU_AADDU, IALU_AADD, IALU_ASUBU, IALU_ASUB: early = average;
      IALU_AND: early = a_i & b_i;
      IALU_OR: early = a_i | b_i;
      IALU_XOR: early = a_i ^ b_i;
      IALU_SLL: early = shift_left[width_i];
      IALU_SRL, IALU_SRA, IALU_NSRL, IALU_NSRA, IALU_SSRL, IALU_SSRA, IALU_NCLIPU, IALU_NCLIP:
      early = shift_right[width_i];
      IALU_MINU, IALU_MIN, IALU_MAXU, IALU_MAX, IALU_MERGE:
      early = (a_i & bit_take_a) | (b_i & ~bit_take_a);
      IALU_MV: early = a_i;
      IALU_ZEXT, IALU_SEXT, IALU_MVNR: early = b_i;
      default: early = '0;
    endcase

    unique case (op_i)
      IALU_AADDU, IALU_AADD, IALU_ASUBU, IALU_ASUB: begin
        early_round  = elem_average_round;
        early_sticky = '0;
      end
      IALU_SSRL, IALU_SSRA, IALU_NCLIPU, IALU_NCLIP: begin
        early_round  = shift_round[width_i];
        early_sticky = shift_sticky[width_i];
      end
      default: begin
        early_round  = '0;
        early_sticky = '0;
      end
    endcase
  end

  // Stage register
  logic [    LANE_W-1:0] value_q;
  logic [LANE_BYTES-1:0] round_q;
  logic [LANE_BYTES-1:0] sticky_q;
  logic [LANE_BYTES-1:0] overflow_q;
  logic [LANE_BYTES-1:0] saturate_low_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      value_q <= early;
      round_q <= early_round;
      sticky_q <= early_sticky;
      overflow_q <= elem_overflow;
      saturate_low_q <= elem_saturate_low;
    end
  end

  // Rounding increment
  logic [LANE_BYTES-1:0] late_first;
  logic [LANE_BYTES-1:0] increment;
  logic [    LANE_W-1:0] rounded;

  always_comb begin
    logic [LANE_BYTES-1:0] low_bit;
    logic [LANE_BYTES-1:0] byte_increment;
    logic [SumW-1:0] inc_x;
    logic [SumW-1:0] inc_y;
    logic [SumW-1:0] inc_sum;

    late_first = first_bytes(late_width_i);
    for (int k = 0; k < LANE_BYTES; k++) begin
      low_bit[k] = value_q[8*k];
    end
    low_bit = element_pick_low(low_bit, late_width_i);

    unique case (vxrm_i)
      VXRM_RNU: increment = round_q;
      VXRM_RNE: increment = round_q & (sticky_q | low_bit);
      VXRM_RDN: increment = '0;
      default:  increment = ~low_bit & (round_q | sticky_q);
    endcase

    byte_increment = element_spread(increment, late_width_i);
    for (int k = 0; k < LANE_BYTES; k++) begin
      inc_x[9*k] = late_first[k] ? byte_increment[k] : 1'b1;
      inc_y[9*k] = late_first[k] ? byte_increment[k] : 1'b0;
      inc_x[9*k+1+:8] = value_q[8*k+:8];
      inc_y[9*k+1+:8] = '0;
    end
    inc_x[SumW-1] = 1'b0;
    inc_y[SumW-1] = 1'b0;
    inc_sum = inc_x + inc_y;
    for (int k = 0; k < LANE_BYTES; k++) begin
      rounded[8*k+:8] = inc_sum[9*k+1+:8];
    end
  end

  // Narrowing clip per source width
  logic [    LANE_W-1:0] clip_value[NumWidths];
  logic [LANE_BYTES-1:0] clip_sat  [NumWidths];

  assign clip_value[0] = '0;
  assign clip_sat[0]   = '0;

  for (genvar width = 1; width < NumWidths; width++) begin : g_clip
    localparam int unsigned ElemW = 8 << width;
    localparam int unsigned HalfW = ElemW / 2;
    localparam int unsigned NumElems = LANE_W / ElemW;

    logic [    LANE_W-1:0] value;
    logic [LANE_BYTES-1:0] sat;

    for (genvar elem = 0; elem < NumElems; elem++) begin : g_elem
      logic [ElemW-1:0] wide;
      logic [HalfW-1:0] low;
      logic             out_of_range;

      assign wide = rounded[elem*ElemW+:ElemW];
      always_comb begin
        if (late_op_i == IALU_NCLIP) begin
          out_of_range = !((&wide[ElemW-1:HalfW-1]) || !(|wide[ElemW-1:HalfW-1]));
          low = out_of_range ? {wide[ElemW-1], {(HalfW - 1) {!wide[ElemW-1]}}} : wide[HalfW-1:0];
        end else begin
          out_of_range = |wide[ElemW-1:HalfW];
          low = out_of_range ? '1 : wide[HalfW-1:0];
        end
      end
      assign value[elem*ElemW+:ElemW] = {{HalfW{1'b0}}, low};
      assign sat[elem] = out_of_range;
    end

    assign sat[LANE_BYTES-1:NumElems] = '0;
    assign clip_value[width] = value;
    assign clip_sat[width] = sat;
  end

  // Saturated sum
  logic [LANE_W-1:0] saturated;

  always_comb begin
    logic [LANE_BYTES-1:0] byte_overflow;
    logic [LANE_BYTES-1:0] byte_low;
    logic [LANE_BYTES-1:0] byte_top;
    logic signed_sat;

    signed_sat = late_op_i inside {IALU_SADD, IALU_SSUB};
    byte_overflow = element_spread(overflow_q, late_width_i);
    byte_low = element_spread(saturate_low_q, late_width_i);
    byte_top = first_bytes(late_width_i);
    byte_top = {byte_top[0], byte_top[LANE_BYTES-1:1]};
    saturated = value_q;
    for (int k = 0; k < LANE_BYTES; k++) begin
      if (byte_overflow[k]) begin
        saturated[8*k+:8] = {8{!byte_low[k]}};
        if (signed_sat && byte_top[k]) begin
          saturated[8*k+7] = byte_low[k];
        end
      end
    end
  end

  assign early_result_o = early;
  assign early_narrow_o = narrow_halves(early, width_i);
  assign flag_o = flag;

  // Second-stage result
  always_comb begin
    result_o = value_q;
    narrow_o = narrow_halves(value_q, late_width_i);
    sat_o = '0;
    unique case (late_op_i)
      IALU_SADDU, IALU_SADD, IALU_SSUBU, IALU_SSUB: begin
        result_o = saturated;
        sat_o = overflow_q;
      end
      IALU_NCLIPU, IALU_NCLIP: begin
        narrow_o = narrow_halves(clip_value[late_width_i], late_width_i);
        sat_o = clip_sat[late_width_i];
      end
      default: result_o = rounded;
    endcase
  end

  `MVU_ASSERT_INIT(LaneIsEightBytes, LANE_W == 64 && LANE_BYTES == 8)

endmodule
