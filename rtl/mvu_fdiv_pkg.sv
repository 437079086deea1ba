// FP divide types and helpers
package mvu_fdiv_pkg;
  import mvu_pkg::*;

  // Signed exponent of an unpacked value, wide enough for a quotient of two
  // normalized FP64 subnormals
  localparam int unsigned EXP_W = 14;

  // Round to odd for vfncvt.rod, in a reserved frm encoding
  localparam logic [2:0] RM_ODD = 3'd5;

  typedef enum logic [2:0] {
    KIND_DIV,
    KIND_CVT,
    KIND_EST,
    KIND_CMP,
    KIND_MINMAX,
    KIND_SGNJ,
    KIND_CLASSIFY
  } fdiv_kind_e;

  // Operation side, FP or integer
  typedef struct packed {
    logic  is_int;
    logic  is_signed;
    vsew_e size;
  } num_fmt_t;

  typedef struct packed {
    fdiv_op_e   op;
    fdiv_kind_e kind;
    vsew_e      width;
    num_fmt_t   src;
    num_fmt_t   dst;
    logic       narrow;
    logic       mask_dst;
    logic [2:0] rm;
  } cfg_t;

  // Element between the stages. A finished element carries its result in
  // value; otherwise value is a significand with its MSB at bit MAX_W - 1 of
  // the slice, worth 2^exp.
  typedef enum logic [1:0] {
    ELEM_DONE,
    ELEM_ROUND,
    ELEM_EST
  } elem_kind_e;

  typedef struct packed {
    elem_kind_e       kind;
    logic             sign;
    logic [EXP_W-1:0] exp;
    logic [63:0]      value;
    logic             sticky;
    logic [4:0]       flags;
  } elem_t;

  // Element after alignment
  typedef struct packed {
    logic             done;
    logic             sign;
    logic [EXP_W-1:0] exp;
    logic [63:0]      value;
    logic             round_bit;
    logic             guard_bit;
    logic             sticky;
    logic [4:0]       flags;
  } aligned_t;

  localparam logic [4:0] FLAG_NX = 5'b00001;
  localparam logic [4:0] FLAG_UF = 5'b00010;
  localparam logic [4:0] FLAG_OF = 5'b00100;
  localparam logic [4:0] FLAG_DZ = 5'b01000;
  localparam logic [4:0] FLAG_NV = 5'b10000;

  // FP geometry by format size
  function automatic int unsigned mant_bits(input vsew_e size);
    unique case (size)
      SEW_16:  return 10;
      SEW_32:  return 23;
      default: return 52;
    endcase
  endfunction

  function automatic int unsigned exp_bits(input vsew_e size);
    unique case (size)
      SEW_16:  return 5;
      SEW_32:  return 8;
      default: return 11;
    endcase
  endfunction

  function automatic int bias_of(input vsew_e size);
    unique case (size)
      SEW_16:  return 15;
      SEW_32:  return 127;
      default: return 1023;
    endcase
  endfunction

  function automatic logic [63:0] canonical_nan(input vsew_e size);
    unique case (size)
      SEW_16:  return 64'h7e00;
      SEW_32:  return 64'h7fc0_0000;
      default: return 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  function automatic logic [63:0] infinity(input logic sign, input vsew_e size);
    unique case (size)
      SEW_16:  return {48'b0, sign, 15'h7c00};
      SEW_32:  return {32'b0, sign, 31'h7f80_0000};
      default: return {sign, 63'h7ff0_0000_0000_0000};
    endcase
  endfunction

  function automatic logic [63:0] max_finite(input logic sign, input vsew_e size);
    unique case (size)
      SEW_16:  return {48'b0, sign, 15'h7bff};
      SEW_32:  return {32'b0, sign, 31'h7f7f_ffff};
      default: return {sign, 63'h7fef_ffff_ffff_ffff};
    endcase
  endfunction

  function automatic logic [63:0] zero_of(input logic sign, input vsew_e size);
    return 64'(sign) << (sew_bits(size) - 1);
  endfunction

  // Integer saturation bounds, zero-extended
  function automatic logic [63:0] int_max(input logic is_signed, input vsew_e size);
    logic [63:0] ones;
    ones = ~64'd0 >> (64 - sew_bits(size));
    return is_signed ? (ones >> 1) : ones;
  endfunction

  function automatic logic [63:0] int_min(input logic is_signed, input vsew_e size);
    return is_signed ? (64'd1 << (sew_bits(size) - 1)) : 64'd0;
  endfunction

  // Raw FP fields
  typedef struct packed {
    logic           sign;
    logic           zero;
    logic           subnormal;
    logic infinite;
    logic           nan;
    logic           snan;
    logic [10:0]    exp_field;
    logic [51:0]    mant;
  } fp_fields_t;

  function automatic fp_fields_t fp_fields(input logic [63:0] raw, input vsew_e size);
    fp_fields_t fields;
    logic exp_zero;
    logic exp_ones;
    unique case (size)
      SEW_16: begin
        fields.sign = raw[15];
        fields.exp_field = 11'(raw[14:10]);
        fields.mant = 52'(raw[9:0]);
        exp_ones = &raw[14:10];
      end
      SEW_32: begin
        fields.sign = raw[31];
        fields.exp_field = 11'(raw[30:23]);
        fields.mant = 52'(raw[22:0]);
        exp_ones = &raw[30:23];
      end
      default: begin
        fields.sign = raw[63];
        fields.exp_field = raw[62:52];
        fields.mant = raw[51:0];
        exp_ones = &raw[62:52];
      end
    endcase
    exp_zero = (fields.exp_field == '0);
    fields.zero = exp_zero && (fields.mant == '0);
    fields.subnormal = exp_zero && (fields.mant != '0);
    fields.infinite = exp_ones && (fields.mant == '0);
    fields.nan = exp_ones && (fields.mant != '0);
    fields.snan = fields.nan && !fields.mant[mant_bits(size)-1];
    return fields;
  endfunction

  // Significand with the hidden bit at bit 63, and the exponent of bit 63.
  // Each reads only the fields it needs.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [63:0] fp_significand(input fp_fields_t fields, input vsew_e size);
    logic [63:0] sig;
    sig = {!(fields.subnormal || fields.zero), fields.mant, 11'b0};
    unique case (size)
      SEW_16:  sig = {!(fields.subnormal || fields.zero), fields.mant[9:0], 53'b0};
      SEW_32:  sig = {!(fields.subnormal || fields.zero), fields.mant[22:0], 40'b0};
      default: ;
    endcase
    return sig;
  endfunction

  function automatic logic [EXP_W-1:0] fp_exponent(input fp_fields_t fields, input vsew_e size);
    logic [EXP_W-1:0] biased;
    biased = fields.subnormal ? EXP_W'(1) : EXP_W'(fields.exp_field);
    return biased - EXP_W'(bias_of(size));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Round-up decision. Round to odd never increments.
  function automatic logic round_up(input logic [2:0] rm, input logic sign, input logic lsb,
                                    input logic round_bit, input logic sticky);
    unique case (rm)
      FRM_RNE: return round_bit && (sticky || lsb);
      FRM_RTZ: return 1'b0;
      FRM_RDN: return sign && (round_bit || sticky);
      FRM_RUP: return !sign && (round_bit || sticky);
      FRM_RMM: return round_bit;
      default: return 1'b0;
    endcase
  endfunction

endpackage
