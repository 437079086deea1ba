// One 64-bit lane of the integer ALU at a run-time element width
`include "mvu_assert.svh"

module mvu_ialu_lane
  import mvu_pkg::*;
(
  input  ialu_op_e                  op_i,
  input  vsew_e                     width_i,
  input  logic                      use_carry_i,
  input  logic     [    LANE_W-1:0] a_i,
  input  logic     [    LANE_W-1:0] b_i,
  input  logic     [LANE_BYTES-1:0] v0_i,
  output logic     [    LANE_W-1:0] result_o,
  output logic     [LANE_BYTES-1:0] flag_o,
  output logic     [  LANE_W/2-1:0] narrow_o
);

  localparam int unsigned NumWidths = 4;
  localparam int unsigned SumW = LANE_W + LANE_BYTES + 1;

  // Bit j of an element vector belongs to element j of the lane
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

  // Operation classes
  logic subtract;
  logic reverse;
  logic arithmetic_shift;

  always_comb begin
    unique case (op_i)
      IALU_SUB, IALU_RSUB, IALU_SBC, IALU_MSBC, IALU_WSUBU, IALU_WSUB, IALU_MSEQ, IALU_MSNE,
      IALU_MSLTU, IALU_MSLT, IALU_MSLEU, IALU_MSLE, IALU_MSGTU, IALU_MSGT, IALU_MINU, IALU_MIN,
      IALU_MAXU, IALU_MAX:
      subtract = 1'b1;
      default: subtract = 1'b0;
    endcase
    reverse = (op_i == IALU_RSUB);
    arithmetic_shift = (op_i == IALU_SRA) || (op_i == IALU_NSRA);
  end

  // Element boundaries at byte granularity
  logic [LANE_BYTES-1:0] byte_first;
  logic [LANE_BYTES-1:0] byte_v0;

  always_comb begin
    for (int k = 0; k < LANE_BYTES; k++) begin
      byte_first[k] = (3'(k) & ~(3'b111 << width_i)) == 3'd0;
    end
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

  // Compares, taken at the top byte of every element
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

  always_comb begin
    elem_valid = element_pick('1, width_i);
    elem_equal = element_pick(byte_equal, width_i);
    elem_less_unsigned = element_pick(byte_less_unsigned, width_i);
    elem_less_signed = element_pick(byte_less_signed, width_i);
    elem_carry = element_pick(byte_carry, width_i);

    unique case (op_i)
      IALU_MSEQ:  flag_o = elem_equal;
      IALU_MSNE:  flag_o = ~elem_equal;
      IALU_MSLTU: flag_o = elem_less_unsigned;
      IALU_MSLT:  flag_o = elem_less_signed;
      IALU_MSLEU: flag_o = elem_less_unsigned | elem_equal;
      IALU_MSLE:  flag_o = elem_less_signed | elem_equal;
      IALU_MSGTU: flag_o = ~(elem_less_unsigned | elem_equal);
      IALU_MSGT:  flag_o = ~(elem_less_signed | elem_equal);
      IALU_MADC:  flag_o = elem_carry;
      IALU_MSBC:  flag_o = ~elem_carry;
      default:    flag_o = '0;
    endcase
    flag_o &= elem_valid;

    unique case (op_i)
      IALU_MINU: elem_take_a = ~elem_less_unsigned;
      IALU_MIN:  elem_take_a = ~elem_less_signed;
      IALU_MAXU: elem_take_a = elem_less_unsigned;
      IALU_MAX:  elem_take_a = elem_less_signed;
      default:   elem_take_a = v0_i;
    endcase
  end

  // Shifters, one bank per element width
  logic [LANE_W-1:0] shift_left [NumWidths];
  logic [LANE_W-1:0] shift_right[NumWidths];

  for (genvar width = 0; width < NumWidths; width++) begin : g_shift
    localparam int unsigned ElemW = 8 << width;
    localparam int unsigned AmountW = $clog2(ElemW);

    logic [LANE_W-1:0] left;
    logic [LANE_W-1:0] right;

    for (genvar elem = 0; elem < LANE_W / ElemW; elem++) begin : g_elem
      logic [  ElemW-1:0] value;
      logic [AmountW-1:0] amount;

      assign value = b_i[elem*ElemW+:ElemW];
      assign amount = a_i[elem*ElemW+:AmountW];
      assign left[elem*ElemW+:ElemW] = value << amount;
      assign right[elem*ElemW+:ElemW] = arithmetic_shift ? ElemW'($signed(
          value
      ) >>> amount) : value >> amount;
    end

    assign shift_left[width]  = left;
    assign shift_right[width] = right;
  end

  // Narrowing keeps the low half of every shifted element
  logic [LANE_W-1:0] right_at_width;

  always_comb begin
    right_at_width = shift_right[width_i];
    unique case (width_i)
      SEW_16:
      narrow_o = {
        right_at_width[55:48], right_at_width[39:32], right_at_width[23:16], right_at_width[7:0]
      };
      SEW_32: narrow_o = {right_at_width[47:32], right_at_width[15:0]};
      SEW_64: narrow_o = right_at_width[31:0];
      default: narrow_o = '0;
    endcase
  end

  // Result select
  logic [LANE_BYTES-1:0] byte_take_a;
  logic [LANE_W-1:0] bit_take_a;

  always_comb begin
    byte_take_a = element_spread(elem_take_a, width_i);
    for (int k = 0; k < LANE_BYTES; k++) begin
      bit_take_a[8*k+:8] = {8{byte_take_a[k]}};
    end

    unique case (op_i)
      IALU_ADD, IALU_SUB, IALU_RSUB, IALU_ADC, IALU_SBC, IALU_WADDU, IALU_WADD, IALU_WSUBU,
      IALU_WSUB:
      result_o = sum;
      IALU_AND: result_o = a_i & b_i;
      IALU_OR: result_o = a_i | b_i;
      IALU_XOR: result_o = a_i ^ b_i;
      IALU_SLL: result_o = shift_left[width_i];
      IALU_SRL, IALU_SRA: result_o = right_at_width;
      IALU_MINU, IALU_MIN, IALU_MAXU, IALU_MAX, IALU_MERGE:
      result_o = (a_i & bit_take_a) | (b_i & ~bit_take_a);
      IALU_MV: result_o = a_i;
      IALU_ZEXT, IALU_SEXT, IALU_MVNR: result_o = b_i;
      default: result_o = '0;
    endcase
  end

  `MVU_ASSERT_INIT(LaneIsEightBytes, LANE_W == 64 && LANE_BYTES == 8)

endmodule
