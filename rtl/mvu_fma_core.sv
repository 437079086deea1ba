// One fused multiply-add datapath of precision P (53, 24 or 11 bits). It
// computes a * b + c for any format up to its own and rounds once at the
// destination format. The product arrives from the lane's shared multiplier
// as three carry-save rows in this core's frame, and the core handles
// exponents, specials, addend alignment, the final add, normalization and
// rounding over six register stages. It has no stall and no valid bit,
// because the caller keeps the control pipeline beside it.
`include "mvu_assert.svh"

module mvu_fma_core
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
#(
  parameter int unsigned P = 53
) (
  input  logic                     clk_i,
  input  fma_ctl_t                 ctl_i,
  input  logic     [63:0]          m1_i,
  input  logic     [63:0]          m2_i,
  input  logic     [63:0]          add_i,
  input  logic     [ 2:0][2*P-1:0] prod_rows_i,
  output logic     [63:0]          result_o,
  output logic     [ 4:0]          flags_o
);

  // Sum window: the addend may sit up to P+3 bits above the product's unit
  // bit, so W = 3P+4 bits hold both with two guard bits under the product.
  localparam int unsigned W = 3 * P + 4;
  localparam int unsigned TW = W + 2;
  localparam int unsigned MW = W + 1;
  localparam int unsigned PW = 2 * P;
  localparam int unsigned ShW = $clog2(W + 1);
  localparam int unsigned LzW = $clog2(MW + 1);
  localparam int unsigned TzW = $clog2(P + 1);
  localparam int unsigned LzPW = $clog2(P + 1);
  localparam int unsigned EW = 14;
  localparam int unsigned TopW = P + 3;
  localparam int unsigned NumFmt = (P >= 53) ? 3 : (P >= 24) ? 2 : 1;

  // fflags bits
  localparam int unsigned FlagNv = 4;
  localparam int unsigned FlagOf = 2;
  localparam int unsigned FlagUf = 1;
  localparam int unsigned FlagNx = 0;

  typedef logic signed [EW-1:0] exp_t;

  typedef struct packed {
    logic         sign;
    exp_t         exp;
    logic [P-1:0] sig;
    logic         zero;
    logic         infinite;
    logic         nan;
    logic         snan;
  } operand_t;

  // Unpacked value is sig * 2^(exp - (P-1)), and a subnormal keeps exp at emin
  function automatic operand_t unpack(input logic [63:0] raw, input vsew_e fmt);
    operand_t        value;
    logic     [10:0] biased;
    logic     [51:0] frac;
    logic            top_exp;
    exp_t            bias;
    unique case (fmt)
      SEW_16: begin
        value.sign = raw[15];
        biased = 11'(raw[14:10]);
        frac = {raw[9:0], 42'b0};
        top_exp = &raw[14:10];
        bias = exp_t'(15);
      end
      SEW_32: begin
        value.sign = raw[31];
        biased = 11'(raw[30:23]);
        frac = {raw[22:0], 29'b0};
        top_exp = &raw[30:23];
        bias = exp_t'(127);
      end
      default: begin
        value.sign = raw[63];
        biased = raw[62:52];
        frac = raw[51:0];
        top_exp = &raw[62:52];
        bias = exp_t'(1023);
      end
    endcase
    value.zero = (biased == '0) && (frac == '0);
    value.infinite = top_exp && (frac == '0);
    value.nan = top_exp && (frac != '0);
    value.snan = value.nan && !frac[51];
    value.exp = (biased == '0) ? exp_t'(1) - bias : exp_t'(biased) - bias;
    value.sig = {biased != '0, frac[51-:P-1]};
    return value;
  endfunction

  function automatic exp_t emin_of(input vsew_e fmt);
    unique case (fmt)
      SEW_16:  return exp_t'(-14);
      SEW_32:  return exp_t'(-126);
      default: return exp_t'(-1022);
    endcase
  endfunction

  function automatic logic round_up(input frm_e rm, input logic sign, input logic lsb,
                                    input logic guard, input logic sticky);
    unique case (rm)
      FRM_RNE: return guard && (sticky || lsb);
      FRM_RDN: return sign && (guard || sticky);
      FRM_RUP: return !sign && (guard || sticky);
      FRM_RMM: return guard;
      default: return 1'b0;
    endcase
  endfunction

  // Stage 1: unpack, specials, exponents

  operand_t op_a, op_b, op_c;
  logic sign_prod, sign_add, eff_sub;
  logic res_nan, res_inf, inf_sign, invalid, prod_zero;
  exp_t exp_prod, exp_diff, exp_ref;
  logic [ShW-1:0] shamt;
  logic addend_off;
  logic [TzW-1:0] addend_tz;

  operand_t addend_raw;
  logic [LzPW-1:0] addend_lz;
  logic addend_norm;
  logic addend_raw_empty;

  assign addend_raw = unpack(add_i, ctl_i.fmt_add);

  mvu_fma_lzc #(
      .WIDTH(P)
  ) u_addend_lz (
      .data_i (addend_raw.sig),
      .count_o(addend_lz),
      .empty_o(addend_raw_empty)
  );

  always_comb begin
    logic inf_times_zero, prod_inf;
    op_a = unpack(m1_i, ctl_i.fmt_m1);
    op_b = unpack(m2_i, ctl_i.fmt_m2);
    op_c = addend_raw;
    if (ctl_i.sel_m2 == FSRC_CONST) begin
      op_b = '0;
      op_b.sig = P'(1) << (P - 1);
    end

    // A widened addend that is subnormal in its own format is normal in the
    // destination format. It is normalized here, because the addend-anchored
    // case below relies on a full-precision addend.
    addend_norm = (ctl_i.fmt_add != ctl_i.fmt_dst) && !op_c.sig[P-1] && !op_c.zero;
    if (addend_norm) begin
      op_c.sig = op_c.sig << addend_lz;
      op_c.exp = op_c.exp - exp_t'(addend_lz);
    end

    sign_prod = op_a.sign ^ op_b.sign ^ ctl_i.neg_prod;
    if (ctl_i.sel_add == FSRC_CONST) begin
      op_c = '0;
      op_c.zero = 1'b1;
      sign_add = sign_prod;
    end else begin
      sign_add = op_c.sign ^ ctl_i.neg_add;
    end
    eff_sub = sign_prod ^ sign_add;

    // Specials
    inf_times_zero = (op_a.infinite && op_b.zero) || (op_a.zero && op_b.infinite);
    prod_zero = op_a.zero || op_b.zero;
    prod_inf = (op_a.infinite || op_b.infinite) && !(op_a.nan || op_b.nan) && !prod_zero;
    res_nan = op_a.nan || op_b.nan || op_c.nan || inf_times_zero ||
        (prod_inf && op_c.infinite && eff_sub);
    invalid = op_a.snan || op_b.snan || op_c.snan || inf_times_zero ||
        (prod_inf && op_c.infinite && eff_sub);
    res_inf = !res_nan && (prod_inf || op_c.infinite);
    inf_sign = prod_inf ? sign_prod : sign_add;

    // Addend placement against the product. An addend more than P+3 bits
    // above the product goes to the top of the window and the product stays
    // where it is, because below the addend's round bit it only acts as a
    // sticky bit. A zero product takes the same path.
    exp_prod = op_a.exp + op_b.exp;
    exp_diff = op_c.exp - exp_prod;
    addend_off = 1'b0;
    exp_ref = exp_prod;
    shamt = '0;
    if (op_c.zero) begin
      addend_off = 1'b1;
    end else if (prod_zero || exp_diff >= exp_t'(P + 3)) begin
      exp_ref = op_c.exp - exp_t'(P + 3);
    end else if (exp_diff <= -exp_t'(2 * P + 1)) begin
      shamt = ShW'(W);
    end else begin
      shamt = ShW'(exp_t'(P + 3) - exp_diff);
    end

  end

  // Addend bits that fall below the window only make a sticky bit
  logic [P-1:0] addend_rev;
  logic         addend_empty;

  always_comb begin
    for (int i = 0; i < P; i++) begin
      addend_rev[i] = addend_raw.sig[P-1-i];
    end
  end

  mvu_fma_lzc #(
      .WIDTH(P)
  ) u_tz (
      .data_i (addend_rev),
      .count_o(addend_tz),
      .empty_o(addend_empty)
  );

  logic [2:0][PW-1:0] s1_rows_q;
  logic [P-1:0] s1_sig_c_q;
  logic [ShW-1:0] s1_shamt_q;
  logic [TzW-1:0] s1_tz_q;
  logic s1_addend_off_q, s1_sign_prod_q, s1_eff_sub_q;
  logic s1_nan_q, s1_inf_q, s1_inf_sign_q, s1_invalid_q, s1_both_zero_q;
  exp_t  s1_exp_ref_q;
  vsew_e s1_fmt_q;
  frm_e  s1_rm_q;

  always_ff @(posedge clk_i) begin
    s1_rows_q <= prod_rows_i;
    s1_sig_c_q <= op_c.sig;
    s1_shamt_q <= shamt;
    s1_tz_q <= addend_norm ? addend_tz + TzW'(addend_lz) : addend_tz;
    s1_addend_off_q <= addend_off;
    s1_sign_prod_q <= sign_prod;
    s1_eff_sub_q <= eff_sub;
    s1_nan_q <= res_nan;
    s1_inf_q <= res_inf;
    s1_inf_sign_q <= inf_sign;
    s1_invalid_q <= invalid;
    s1_both_zero_q <= prod_zero && op_c.zero;
    s1_exp_ref_q <= exp_ref;
    s1_fmt_q <= ctl_i.fmt_dst;
    s1_rm_q <= ctl_i.rm;
  end

  // Stage 2: align the addend and merge it into the product rows

  logic [W-1:0] addend_aligned;
  logic addend_sticky;
  logic [4:0][TW-1:0] merge_rows;
  logic [1:0][TW-1:0] sum_rows;

  always_comb begin
    addend_aligned = s1_addend_off_q ? '0 : ({s1_sig_c_q, (2 * P + 4)'(0)} >> s1_shamt_q);
    addend_sticky = !s1_addend_off_q && (s1_shamt_q > ShW'(2 * P + 4)) &&
        ((ShW + 1)'(s1_tz_q) < (ShW + 1)'(s1_shamt_q) - (ShW + 1)'(2 * P + 4));
    for (int row = 0; row < 3; row++) begin
      merge_rows[row] = TW'(s1_rows_q[row]) << 2;
    end
    merge_rows[3] = s1_eff_sub_q ? ~TW'(addend_aligned) : TW'(addend_aligned);
    merge_rows[4] = TW'(s1_eff_sub_q && !addend_sticky);
  end

  mvu_fma_csa #(
      .WIDTH   (TW),
      .ROWS_IN (5),
      .ROWS_OUT(2)
  ) u_tree_lower (
      .rows_i(merge_rows),
      .rows_o(sum_rows)
  );

  logic [1:0][TW-1:0] s2_rows_q;
  logic s2_sticky_q, s2_sign_prod_q, s2_eff_sub_q;
  logic s2_nan_q, s2_inf_q, s2_inf_sign_q, s2_invalid_q, s2_both_zero_q;
  exp_t  s2_exp_ref_q;
  vsew_e s2_fmt_q;
  frm_e  s2_rm_q;

  always_ff @(posedge clk_i) begin
    s2_rows_q <= sum_rows;
    s2_sticky_q <= addend_sticky;
    s2_sign_prod_q <= s1_sign_prod_q;
    s2_eff_sub_q <= s1_eff_sub_q;
    s2_nan_q <= s1_nan_q;
    s2_inf_q <= s1_inf_q;
    s2_inf_sign_q <= s1_inf_sign_q;
    s2_invalid_q <= s1_invalid_q;
    s2_both_zero_q <= s1_both_zero_q;
    s2_exp_ref_q <= s1_exp_ref_q;
    s2_fmt_q <= s1_fmt_q;
    s2_rm_q <= s1_rm_q;
  end

  // Stage 3: carry-propagate add

  logic [TW-1:0] s3_sum_q;
  logic s3_sticky_q, s3_sign_prod_q, s3_eff_sub_q;
  logic s3_nan_q, s3_inf_q, s3_inf_sign_q, s3_invalid_q, s3_both_zero_q;
  exp_t  s3_exp_ref_q;
  vsew_e s3_fmt_q;
  frm_e  s3_rm_q;

  always_ff @(posedge clk_i) begin
    s3_sum_q <= s2_rows_q[0] + s2_rows_q[1];
    s3_sticky_q <= s2_sticky_q;
    s3_sign_prod_q <= s2_sign_prod_q;
    s3_eff_sub_q <= s2_eff_sub_q;
    s3_nan_q <= s2_nan_q;
    s3_inf_q <= s2_inf_q;
    s3_inf_sign_q <= s2_inf_sign_q;
    s3_invalid_q <= s2_invalid_q;
    s3_both_zero_q <= s2_both_zero_q;
    s3_exp_ref_q <= s2_exp_ref_q;
    s3_fmt_q <= s2_fmt_q;
    s3_rm_q <= s2_rm_q;
  end

  // Stage 4: magnitude and sign. With an addend sticky bit the sum was taken
  // without the +1 of the negation, so the sticky stands for the fraction
  // below and a negative sum is just inverted.

  logic [MW-1:0] magnitude;
  logic sum_negative;
  exp_t exp_base, sub_limit;

  always_comb begin
    logic [MW-1:0] inverted;
    sum_negative = s3_sum_q[TW-1];
    inverted = ~s3_sum_q[MW-1:0];
    if (!sum_negative) begin
      magnitude = s3_sum_q[MW-1:0];
    end else if (s3_sticky_q) begin
      magnitude = inverted;
    end else begin
      magnitude = inverted + MW'(1);
    end
    exp_base  = s3_exp_ref_q + exp_t'(P + 4);
    sub_limit = exp_base - emin_of(s3_fmt_q);
  end

  logic [MW-1:0] s4_mag_q;
  logic s4_sticky_q, s4_sign_q, s4_zero_sign_q;
  logic s4_nan_q, s4_inf_q, s4_inf_sign_q, s4_invalid_q;
  exp_t s4_exp_base_q, s4_sub_limit_q;
  vsew_e s4_fmt_q;
  frm_e  s4_rm_q;

  always_ff @(posedge clk_i) begin
    s4_mag_q <= magnitude;
    s4_sticky_q <= s3_sticky_q;
    s4_sign_q <= s3_sign_prod_q ^ sum_negative;
    s4_zero_sign_q <= (s3_both_zero_q && !s3_eff_sub_q) ? s3_sign_prod_q : (s3_rm_q == FRM_RDN);
    s4_nan_q <= s3_nan_q;
    s4_inf_q <= s3_inf_q;
    s4_inf_sign_q <= s3_inf_sign_q;
    s4_invalid_q <= s3_invalid_q;
    s4_exp_base_q <= exp_base;
    s4_sub_limit_q <= sub_limit;
    s4_fmt_q <= s3_fmt_q;
    s4_rm_q <= s3_rm_q;
  end

  // Stage 5: normalize, stopping at the destination's emin

  logic [LzW-1:0] lead_zeros;
  logic mag_empty;
  logic [MW-1:0] normalized;
  logic norm_sticky, exact_zero;
  exp_t exp_top;

  mvu_fma_lzc #(
      .WIDTH(MW)
  ) u_lzc (
      .data_i (s4_mag_q),
      .count_o(lead_zeros),
      .empty_o(mag_empty)
  );

  always_comb begin
    logic [LzW-1:0] shift;
    shift = '0;
    normalized = '0;
    norm_sticky = s4_sticky_q;
    exp_top = s4_exp_base_q;
    exact_zero = mag_empty && !s4_sticky_q;
    if (s4_sub_limit_q < 0) begin
      // Below half the smallest subnormal, so only a sticky bit is left
      norm_sticky = s4_sticky_q || !mag_empty;
    end else begin
      if (exp_t'(lead_zeros) <= s4_sub_limit_q) begin
        shift = lead_zeros;
      end else begin
        shift = LzW'(s4_sub_limit_q);
      end
      normalized = s4_mag_q << shift;
      exp_top = s4_exp_base_q - exp_t'(shift);
    end
  end

  logic [TopW-1:0] s5_top_q;
  logic s5_sticky_q, s5_sign_q, s5_zero_q, s5_zero_sign_q;
  logic s5_nan_q, s5_inf_q, s5_inf_sign_q, s5_invalid_q;
  exp_t  s5_exp_q;
  vsew_e s5_fmt_q;
  frm_e  s5_rm_q;

  always_ff @(posedge clk_i) begin
    s5_top_q <= normalized[MW-1-:TopW];
    s5_sticky_q <= norm_sticky || (normalized[MW-TopW-1:0] != '0);
    s5_sign_q <= s4_sign_q;
    s5_zero_q <= exact_zero;
    s5_zero_sign_q <= s4_zero_sign_q;
    s5_nan_q <= s4_nan_q;
    s5_inf_q <= s4_inf_q;
    s5_inf_sign_q <= s4_inf_sign_q;
    s5_invalid_q <= s4_invalid_q;
    s5_exp_q <= exp_top;
    s5_fmt_q <= s4_fmt_q;
    s5_rm_q <= s4_rm_q;
  end

  // Stage 6: round and pack, one block per format the core serves

  logic [NumFmt-1:0][63:0] fmt_result;
  logic [NumFmt-1:0][ 4:0] fmt_flags;

  for (genvar f = 0; f < NumFmt; f++) begin : g_fmt
    localparam int unsigned Prec = (f == 0) ? 11 : (f == 1) ? 24 : 53;
    localparam int unsigned ExpBits = (f == 0) ? 5 : (f == 1) ? 8 : 11;
    localparam int unsigned Width = 1 + ExpBits + Prec - 1;
    localparam vsew_e Fmt = (f == 0) ? SEW_16 : (f == 1) ? SEW_32 : SEW_64;

    always_comb begin
      logic [Prec-1:0] mant;
      logic guard, guard_fine, sticky_fine, sticky, inexact, up, up_fine;
      logic overflow, tiny, to_inf;
      exp_t exp_field;
      logic [EW+Prec-2:0] rounded;
      logic [Width-1:0] packed_value;

      mant = s5_top_q[TopW-1-:Prec];
      guard = s5_top_q[TopW-1-Prec];
      guard_fine = s5_top_q[TopW-2-Prec];
      sticky_fine = s5_sticky_q || (s5_top_q[TopW-3-Prec:0] != '0);
      sticky = guard_fine || sticky_fine;
      inexact = guard || sticky;
      up = round_up(s5_rm_q, s5_sign_q, mant[0], guard, sticky);
      up_fine = round_up(s5_rm_q, s5_sign_q, guard, guard_fine, sticky_fine);

      exp_field = mant[Prec-1] ? s5_exp_q - emin_of(Fmt) + exp_t'(1) : '0;
      rounded = {exp_field, mant[Prec-2:0]} + (EW + Prec - 1)'(up);
      overflow = $signed(rounded[EW+Prec-2:Prec-1]) >= exp_t'((1 << ExpBits) - 1);
      tiny = !mant[Prec-1] && !((&{mant[Prec-2:0], guard}) && up_fine);
      to_inf = (s5_rm_q == FRM_RNE) || (s5_rm_q == FRM_RMM) ||
          ((s5_rm_q == FRM_RDN) && s5_sign_q) || ((s5_rm_q == FRM_RUP) && !s5_sign_q);

      fmt_flags[f] = '0;
      if (s5_nan_q) begin
        packed_value = {1'b0, {ExpBits{1'b1}}, 1'b1, (Prec - 2)'(0)};
        fmt_flags[f][FlagNv] = s5_invalid_q;
      end else if (s5_inf_q) begin
        packed_value = {s5_inf_sign_q, {ExpBits{1'b1}}, (Prec - 1)'(0)};
      end else if (s5_zero_q) begin
        packed_value = {s5_zero_sign_q, (Width - 1)'(0)};
      end else if (overflow) begin
        packed_value = to_inf ? {s5_sign_q, {ExpBits{1'b1}}, (Prec - 1)'(0)} :
            {s5_sign_q, {(ExpBits - 1) {1'b1}}, 1'b0, {(Prec - 1) {1'b1}}};
        fmt_flags[f][FlagOf] = 1'b1;
        fmt_flags[f][FlagNx] = 1'b1;
      end else begin
        packed_value = {s5_sign_q, rounded[ExpBits+Prec-2:0]};
        fmt_flags[f][FlagUf] = tiny && inexact;
        fmt_flags[f][FlagNx] = inexact;
      end
      fmt_result[f] = 64'(packed_value);
    end
  end

  logic [63:0] result;
  logic [ 4:0] flags;

  always_comb begin
    result = fmt_result[0];
    flags  = fmt_flags[0];
    if (NumFmt > 1 && s5_fmt_q == SEW_32) begin
      result = fmt_result[NumFmt>1?1 : 0];
      flags  = fmt_flags[NumFmt>1?1 : 0];
    end
    if (NumFmt > 2 && s5_fmt_q == SEW_64) begin
      result = fmt_result[NumFmt>2?2 : 0];
      flags  = fmt_flags[NumFmt>2?2 : 0];
    end
  end

  always_ff @(posedge clk_i) begin
    result_o <= result;
    flags_o  <= flags;
  end

  // The lane routes the first multiplicand itself
  logic unused_bits;
  assign unused_bits = ^{addend_empty, addend_raw_empty, ctl_i.sel_m1, op_a.sig, op_b.sig};

  `MVU_ASSERT_INIT(PrecisionKnown, P == 53 || P == 24 || P == 11)

endmodule
