// One element slice of the FP divide unit, MAX_W bits wide. We unpack and
// normalize the source in the first stage or take a finished quotient from
// the lane iterator, align it to the destination's rounding position in the
// second, and round and pack it in the third. Compares, min/max, sign
// injection and classify finish in the first stage and the estimates in the
// second.
`include "mvu_assert.svh"

module mvu_fdiv_elem
  import mvu_pkg::*;
  import mvu_fdiv_pkg::*;
#(
  parameter int unsigned MAX_W = 64
) (
  input logic clk_i,

  input logic s1_load_i,
  input logic s2_load_i,
  input logic s3_load_i,
  input cfg_t cfg0_i,
  input cfg_t cfg1_i,
  input cfg_t cfg2_i,

  input logic  [MAX_W-1:0] a_i,
  input logic  [MAX_W-1:0] b_i,
  input elem_t             div_i,

  output logic [MAX_W-1:0] result_o,
  output logic [      4:0] flags_o
);

  localparam int unsigned CountW = $clog2(MAX_W + 1);
  localparam int unsigned ShiftW = $clog2(MAX_W + 3);
  localparam int unsigned ExtW = MAX_W + 2;

  // Formats this slice cannot hold fold to ones it can, so that synthesis
  // drops their logic. An FP format is never narrower than 16 bits.
  function automatic vsew_e fit(input vsew_e size);
    if (sew_bits(size) > MAX_W) return vsew_e'($clog2(MAX_W / 8));
    return size;
  endfunction

  function automatic vsew_e fit_fp(input vsew_e size);
    return (size == SEW_8) ? SEW_16 : fit(size);
  endfunction

  function automatic cfg_t fit_cfg(input cfg_t cfg);
    cfg_t fitted;
    fitted = cfg;
    fitted.width = fit(cfg.width);
    fitted.src.size = fit(cfg.src.size);
    fitted.dst.size = fit(cfg.dst.size);
    return fitted;
  endfunction

  cfg_t cfg0;
  cfg_t cfg1;
  cfg_t cfg2;

  assign cfg0 = fit_cfg(cfg0_i);
  assign cfg1 = fit_cfg(cfg1_i);
  assign cfg2 = fit_cfg(cfg2_i);

  // Stage 1, unpack and normalize

  logic       [ MAX_W-1:0] pre_sig;
  logic       [ EXP_W-1:0] pre_exp;
  logic                    pre_sign;
  logic       [CountW-1:0] lead_zeros;
  logic                    sig_empty;
  elem_t                   s1_d;
  elem_t                   s1_q;

  // Source unpack
  logic       [      63:0] b_wide;
  logic                    int_sign;
  logic       [ MAX_W-1:0] int_value;
  // The narrower slices keep only the top bits of the significand
  // verilator lint_off UNUSEDSIGNAL
  fp_fields_t              src_fields;
  logic       [      63:0] fp_sig;
  logic       [      63:0] upper_ones;
  // verilator lint_on UNUSEDSIGNAL

  assign b_wide = 64'(b_i);

  always_comb begin
    unique case (cfg0.width)
      SEW_8: begin
        int_sign   = b_wide[7];
        upper_ones = ~64'hff;
      end
      SEW_16: begin
        int_sign   = b_wide[15];
        upper_ones = ~64'hffff;
      end
      SEW_32: begin
        int_sign   = b_wide[31];
        upper_ones = ~64'hffff_ffff;
      end
      default: begin
        int_sign   = b_wide[63];
        upper_ones = '0;
      end
    endcase
  end

  assign int_value = (cfg0.src.is_signed && int_sign) ? (b_i | upper_ones[MAX_W-1:0]) : b_i;
  assign src_fields = fp_fields(b_wide, fit_fp(cfg0.src.size));
  assign fp_sig = fp_significand(src_fields, fit_fp(cfg0.src.size));
  assign pre_sign = cfg0.src.is_int ? (cfg0.src.is_signed && int_sign) : src_fields.sign;
  assign pre_sig = cfg0.src.is_int ? (pre_sign ? -int_value : int_value) : fp_sig[63-:MAX_W];
  assign pre_exp = cfg0.src.is_int ? EXP_W'(MAX_W - 1) : fp_exponent(
      src_fields, fit_fp(cfg0.src.size)
  );

  mvu_lzc #(
      .WIDTH(MAX_W)
  ) u_lzc (
      .data_i (pre_sig),
      .count_o(lead_zeros),
      .empty_o(sig_empty)
  );

  always_comb begin
    // Classes only; the raw fields of a and b are used as they come
    // verilator lint_off UNUSEDSIGNAL
    fp_fields_t src;
    fp_fields_t fa;
    fp_fields_t fb;
    // verilator lint_on UNUSEDSIGNAL
    logic [MAX_W-1:0] sign_bit;
    logic [MAX_W-1:0] mag_a;
    logic [MAX_W-1:0] mag_b;
    logic mag_lt;
    logic mag_eq;
    logic both_zero;
    logic any_nan;
    logic any_snan;
    logic lt_total;
    logic eq;
    logic lt;
    logic new_sign;
    logic [MAX_W-1:0] injected;
    logic [MAX_W-1:0] canonical;
    vsew_e width;

    width = fit_fp(cfg0.width);
    src = fp_fields(64'(b_i), fit_fp(cfg0.src.size));
    fb = fp_fields(64'(b_i), width);
    fa = fp_fields(64'(a_i), width);
    canonical = MAX_W'(canonical_nan(width));

    // Operand comparison, b against a
    sign_bit = MAX_W'(1) << (sew_bits(width) - 1);
    mag_a = a_i & ~sign_bit;
    mag_b = b_i & ~sign_bit;
    mag_lt = mag_b < mag_a;
    mag_eq = mag_b == mag_a;
    both_zero = fa.zero && fb.zero;
    any_nan = fa.nan || fb.nan;
    any_snan = fa.snan || fb.snan;
    lt_total = (fb.sign != fa.sign) ? fb.sign : (fb.sign ? !(mag_lt || mag_eq) : mag_lt);
    eq = (mag_eq && fa.sign == fb.sign) || both_zero;
    lt = lt_total && !both_zero;

    // Sign injection
    unique case (cfg0.op)
      FDIV_SGNJ:  new_sign = fa.sign;
      FDIV_SGNJN: new_sign = !fa.sign;
      default:    new_sign = fa.sign ^ fb.sign;
    endcase
    injected = (b_i & ~sign_bit) | (new_sign ? sign_bit : '0);

    s1_d = '0;
    s1_d.kind = ELEM_DONE;
    s1_d.sign = pre_sign;
    s1_d.exp = pre_exp - EXP_W'(lead_zeros);
    s1_d.value = 64'(pre_sig << lead_zeros);

    unique case (cfg0.kind)
      KIND_CVT: begin
        if (src.nan && !cfg0.src.is_int) begin
          s1_d.flags = (cfg0.dst.is_int || src.snan) ? FLAG_NV : 5'd0;
          s1_d.value = cfg0.dst.is_int ? int_max(cfg0.dst.is_signed, cfg0.dst.size) :
              canonical_nan(fit_fp(cfg0.dst.size));
        end else if (src.infinite && !cfg0.src.is_int) begin
          if (cfg0.dst.is_int) begin
            s1_d.flags = FLAG_NV;
            s1_d.value = src.sign ? int_min(cfg0.dst.is_signed, cfg0.dst.size) :
                int_max(cfg0.dst.is_signed, cfg0.dst.size);
          end else begin
            s1_d.value = infinity(src.sign, fit_fp(cfg0.dst.size));
          end
        end else if (sig_empty) begin
          s1_d.value = cfg0.dst.is_int ? 64'd0 : zero_of(pre_sign, fit_fp(cfg0.dst.size));
        end else begin
          s1_d.kind = ELEM_ROUND;
        end
      end

      KIND_EST: begin
        if (fb.nan) begin
          s1_d.flags = fb.snan ? FLAG_NV : 5'd0;
          s1_d.value = 64'(canonical);
        end else if (fb.zero) begin
          s1_d.flags = FLAG_DZ;
          s1_d.value = infinity(fb.sign, width);
        end else if (cfg0.op == FDIV_RSQRT7 && fb.sign) begin
          s1_d.flags = FLAG_NV;
          s1_d.value = 64'(canonical);
        end else if (fb.infinite) begin
          s1_d.value = zero_of(fb.sign, width);
        end else begin
          s1_d.kind = ELEM_EST;
        end
      end

      KIND_CMP: begin
        unique case (cfg0.op)
          FDIV_MFEQ: s1_d.value[0] = !any_nan && eq;
          FDIV_MFNE: s1_d.value[0] = any_nan || !eq;
          FDIV_MFLT: s1_d.value[0] = !any_nan && lt;
          FDIV_MFLE: s1_d.value[0] = !any_nan && (lt || eq);
          FDIV_MFGT: s1_d.value[0] = !any_nan && !lt && !eq;
          default:   s1_d.value[0] = !any_nan && !lt;
        endcase
        if (cfg0.op inside {FDIV_MFEQ, FDIV_MFNE}) begin
          s1_d.flags = any_snan ? FLAG_NV : 5'd0;
        end else begin
          s1_d.flags = any_nan ? FLAG_NV : 5'd0;
        end
      end

      KIND_MINMAX: begin
        s1_d.flags = any_snan ? FLAG_NV : 5'd0;
        if (fa.nan && fb.nan) begin
          s1_d.value = 64'(canonical);
        end else if (fa.nan) begin
          s1_d.value = 64'(b_i);
        end else if (fb.nan) begin
          s1_d.value = 64'(a_i);
        end else if (lt_total == (cfg0.op == FDIV_MIN)) begin
          s1_d.value = 64'(b_i);
        end else begin
          s1_d.value = 64'(a_i);
        end
      end

      KIND_SGNJ: s1_d.value = 64'(injected);

      KIND_CLASSIFY: begin
        s1_d.value = 64'({
          fb.nan && !fb.snan,
          fb.snan,
          !fb.sign && fb.infinite,
          !fb.sign && !(fb.infinite || fb.nan || fb.zero || fb.subnormal),
          !fb.sign && fb.subnormal,
          !fb.sign && fb.zero,
          fb.sign && fb.zero,
          fb.sign && fb.subnormal,
          fb.sign && !(fb.infinite || fb.nan || fb.zero || fb.subnormal),
          fb.sign && fb.infinite
        });
      end

      // Iterator quotient or root
      default: s1_d = div_i;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (s1_load_i) begin
      s1_q <= s1_d;
    end
  end

  // Stage 2, align or estimate

  logic     [6:0] table_value;
  logic     [6:0] table_index;
  aligned_t       s2_d;
  aligned_t       s2_q;

  mvu_fdiv_est_table u_table (
      .rsqrt_i(cfg1.op == FDIV_RSQRT7),
      .index_i(table_index),
      .value_o(table_value)
  );

  // Table index: seven significand bits, or the LSB of the biased exponent
  // and six bits. Every bias is odd, so that LSB is the inverted LSB of exp.
  always_comb begin
    if (cfg1.op == FDIV_RSQRT7) begin
      table_index = {!s1_q.exp[0], s1_q.value[MAX_W-2-:6]};
    end else begin
      table_index = s1_q.value[MAX_W-2-:7];
    end
  end

  always_comb begin
    logic signed [EXP_W+1:0] exp;
    logic signed [EXP_W+1:0] shift_wide;
    logic signed [EXP_W+1:0] emin;
    logic [ShiftW-1:0] shift;
    logic [ExtW-1:0] extended;
    logic [ExtW-1:0] shifted;
    logic [ExtW-1:0] lost_mask;
    vsew_e width;
    logic signed [EXP_W+1:0] norm_exp;
    logic signed [EXP_W+1:0] out_exp;
    logic [63:0] estimate;
    // verilator lint_off UNUSEDSIGNAL
    logic [63:0] sub_sig;
    // verilator lint_on UNUSEDSIGNAL

    width = fit_fp(cfg1.width);
    exp   = (EXP_W + 2)'($signed(s1_q.exp));

    // Shift to the result LSB
    emin  = (EXP_W + 2)'(1 - bias_of(fit_fp(cfg1.dst.size)));
    if (cfg1.dst.is_int) begin
      shift_wide = (EXP_W + 2)'(MAX_W - 1) - exp;
    end else begin
      shift_wide = (EXP_W + 2)'(MAX_W - 1 - mant_bits(fit_fp(cfg1.dst.size)));
      if (exp < emin) begin
        shift_wide = shift_wide + (emin - exp);
      end
    end
    if (shift_wide < 0) begin
      shift = '0;
    end else if (shift_wide > (EXP_W + 2)'(ExtW)) begin
      shift = ShiftW'(ExtW);
    end else begin
      shift = ShiftW'(shift_wide);
    end

    extended = {s1_q.value[MAX_W-1:0], 2'b00};
    shifted = extended >> shift;
    lost_mask = ~(ExtW'('1) << shift);

    s2_d = '0;
    s2_d.done = (s1_q.kind != ELEM_ROUND);
    s2_d.sign = s1_q.sign;
    s2_d.exp = s1_q.exp;
    s2_d.flags = s1_q.flags;
    s2_d.value = 64'(shifted[ExtW-1:2]);
    s2_d.round_bit = shifted[1];
    s2_d.guard_bit = shifted[0];
    s2_d.sticky = s1_q.sticky || ((extended & lost_mask) != '0);

    // Estimates
    norm_exp = exp + (EXP_W + 2)'(bias_of(width));
    if (cfg1.op == FDIV_RSQRT7) begin
      out_exp = ((EXP_W + 2)'(3 * bias_of(width) - 1) - norm_exp) >>> 1;
    end else begin
      out_exp = (EXP_W + 2)'(2 * bias_of(width) - 1) - norm_exp;
    end

    sub_sig = {1'b1, table_value, 56'b0} >> (out_exp == '0 ? 1 : 2);
    unique case (width)
      SEW_16: begin
        estimate = {48'b0, s1_q.sign, out_exp[4:0], table_value, 3'b0};
        if (out_exp <= 0) estimate = {48'b0, s1_q.sign, 5'b0, sub_sig[62-:10]};
      end
      SEW_32: begin
        estimate = {32'b0, s1_q.sign, out_exp[7:0], table_value, 16'b0};
        if (out_exp <= 0) estimate = {32'b0, s1_q.sign, 8'b0, sub_sig[62-:23]};
      end
      default: begin
        estimate = {s1_q.sign, out_exp[10:0], table_value, 45'b0};
        if (out_exp <= 0) estimate = {s1_q.sign, 11'b0, sub_sig[62-:52]};
      end
    endcase
    if (out_exp > $signed((EXP_W + 2)'(2 * bias_of(width)))) begin
      if (cfg1.rm == FRM_RTZ || (cfg1.rm == FRM_RDN && !s1_q.sign) ||
          (cfg1.rm == FRM_RUP && s1_q.sign)) begin
        estimate = max_finite(s1_q.sign, width);
      end else begin
        estimate = infinity(s1_q.sign, width);
      end
    end
    if (s1_q.kind == ELEM_EST) begin
      s2_d.value = estimate;
      s2_d.flags = (out_exp > $signed((EXP_W + 2)'(2 * bias_of(width)))) ? (FLAG_OF | FLAG_NX) :
          5'd0;
    end else if (s1_q.kind == ELEM_DONE) begin
      s2_d.value = s1_q.value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load_i) begin
      s2_q <= s2_d;
    end
  end

  // Stage 3, round and pack

  logic [MAX_W-1:0] s3_result_d;
  logic [      4:0] s3_flags_d;

  always_comb begin
    logic [MAX_W-1:0] kept;
    logic [MAX_W:0] rounded;
    // verilator lint_off UNUSEDSIGNAL
    logic [64:0] rounded_wide;
    logic [64:0] kept_wide;
    logic [63:0] packed_value;
    logic [63:0] int_result;
    logic [EXP_W+1:0] exp_field;
    // verilator lint_on UNUSEDSIGNAL
    logic inexact;
    logic increment;
    logic signed [EXP_W+1:0] exp;
    logic signed [EXP_W+1:0] emin;
    logic signed [EXP_W+1:0] emax;
    logic [EXP_W+1:0] biased;
    logic fp_overflow;
    logic int_overflow;
    logic mant_ones;
    logic tiny;
    logic carry_unbounded;
    logic above_top;
    logic above_half;
    logic at_half;
    vsew_e dst;
    vsew_e fp_dst;
    logic [2:0] rm;

    dst = cfg2.dst.size;
    fp_dst = fit_fp(dst);
    rm = cfg2.rm;
    kept = s2_q.value[MAX_W-1:0];
    kept_wide = 65'(kept);
    exp = (EXP_W + 2)'($signed(s2_q.exp));
    inexact = s2_q.round_bit || s2_q.guard_bit || s2_q.sticky;
    increment = round_up(rm, s2_q.sign, kept[0], s2_q.round_bit, s2_q.guard_bit || s2_q.sticky);
    rounded = (MAX_W + 1)'(kept) + (MAX_W + 1)'(increment);
    if (rm == RM_ODD) begin
      rounded[0] = kept[0] || inexact;
    end

    // FP destination, one case per format so no field moves at run time
    rounded_wide = 65'(rounded);
    emin = (EXP_W + 2)'(1 - bias_of(fp_dst));
    emax = (EXP_W + 2)'(bias_of(fp_dst));
    biased = (exp >= emin) ? (EXP_W + 2)'(exp + (EXP_W + 2)'(bias_of(fp_dst) - 1)) : '0;
    unique case (fp_dst)
      SEW_16: begin
        exp_field = biased + (EXP_W + 2)'(rounded_wide[11:10]);
        fp_overflow = (exp > emax) || (exp_field >= (EXP_W + 2)'(31));
        mant_ones = (kept_wide[9:0] == '1);
        packed_value = {48'b0, s2_q.sign, exp_field[4:0], rounded_wide[9:0]};
      end
      SEW_32: begin
        exp_field = biased + (EXP_W + 2)'(rounded_wide[24:23]);
        fp_overflow = (exp > emax) || (exp_field >= (EXP_W + 2)'(255));
        mant_ones = (kept_wide[22:0] == '1);
        packed_value = {32'b0, s2_q.sign, exp_field[7:0], rounded_wide[22:0]};
      end
      default: begin
        exp_field = biased + (EXP_W + 2)'(rounded_wide[53:52]);
        fp_overflow = (exp > emax) || (exp_field >= (EXP_W + 2)'(2047));
        mant_ones = (kept_wide[51:0] == '1);
        packed_value = {s2_q.sign, exp_field[10:0], rounded_wide[51:0]};
      end
    endcase

    // Tininess after rounding
    carry_unbounded = mant_ones && s2_q.round_bit &&
        round_up(rm, s2_q.sign, s2_q.round_bit, s2_q.guard_bit, s2_q.sticky);
    tiny = (exp < emin - 1) || (exp == emin - 1 && !carry_unbounded);

    if (fp_overflow) begin
      if (rm == FRM_RTZ || rm == RM_ODD || (rm == FRM_RDN && !s2_q.sign) ||
          (rm == FRM_RUP && s2_q.sign)) begin
        packed_value = max_finite(s2_q.sign, fp_dst);
      end else begin
        packed_value = infinity(s2_q.sign, fp_dst);
      end
    end

    // Integer destination with saturation
    unique case (dst)
      SEW_8: begin
        above_top = rounded_wide[64:8] != '0;
        above_half = rounded_wide[64:7] != '0;
        at_half = rounded_wide[64:7] == 58'd1 && rounded_wide[6:0] == '0;
        int_result = 64'(8'(s2_q.sign ? -rounded_wide[7:0] : rounded_wide[7:0]));
      end
      SEW_16: begin
        above_top = rounded_wide[64:16] != '0;
        above_half = rounded_wide[64:15] != '0;
        at_half = rounded_wide[64:15] == 50'd1 && rounded_wide[14:0] == '0;
        int_result = 64'(16'(s2_q.sign ? -rounded_wide[15:0] : rounded_wide[15:0]));
      end
      SEW_32: begin
        above_top = rounded_wide[64:32] != '0;
        above_half = rounded_wide[64:31] != '0;
        at_half = rounded_wide[64:31] == 34'd1 && rounded_wide[30:0] == '0;
        int_result = 64'(32'(s2_q.sign ? -rounded_wide[31:0] : rounded_wide[31:0]));
      end
      default: begin
        above_top = rounded_wide[64];
        above_half = rounded_wide[64:63] != '0;
        at_half = rounded_wide[64:63] == 2'd1 && rounded_wide[62:0] == '0;
        int_result = s2_q.sign ? -rounded_wide[63:0] : rounded_wide[63:0];
      end
    endcase
    if (s2_q.sign) begin
      int_overflow = cfg2.dst.is_signed ? (above_half && !at_half) : (rounded != '0);
    end else begin
      int_overflow = cfg2.dst.is_signed ? above_half : above_top;
    end
    if (exp >= $signed((EXP_W + 2)'(sew_bits(dst)))) begin
      int_overflow = 1'b1;
    end
    if (int_overflow) begin
      int_result = s2_q.sign ? int_min(cfg2.dst.is_signed, dst) : int_max(cfg2.dst.is_signed, dst);
    end

    if (s2_q.done) begin
      s3_result_d = s2_q.value[MAX_W-1:0];
      s3_flags_d  = s2_q.flags;
    end else if (cfg2.dst.is_int) begin
      s3_result_d = int_result[MAX_W-1:0];
      s3_flags_d  = int_overflow ? FLAG_NV : (inexact ? FLAG_NX : 5'd0);
    end else begin
      s3_result_d = packed_value[MAX_W-1:0];
      s3_flags_d = (fp_overflow ? FLAG_OF : 5'd0) | ((tiny && inexact && !fp_overflow) ? FLAG_UF :
          5'd0) | ((inexact || fp_overflow) ? FLAG_NX : 5'd0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_load_i) begin
      result_o <= s3_result_d;
      flags_o  <= s3_flags_d;
    end
  end

  // Other stages' configuration fields
  logic unused_cfg;
  assign unused_cfg = ^{cfg0, cfg1, cfg2};

  `MVU_ASSERT_INIT(SliceWidth, MAX_W == 16 || MAX_W == 32 || MAX_W == 64)

endmodule
