// FP adder of the reduction engine for the sums, minima and maxima of vfred*
// and vfwred*. Every format runs on one 64-bit datapath because we keep each
// exponent in its own bias and left-align the significand in 53 bits, which
// leaves only the rounding position and the overflow limit to the format.
// FADD_STAGES of 3 drops the register between add and normalize. Min and max
// send the chosen operand through the same path with a zero addend, which is
// exact.
`include "mvu_assert.svh"

module mvu_perm_fadd
  import mvu_pkg::*;
  import mvu_perm_pkg::*;
(
    input  logic                      clk_i,
    // Assertions sample the reset synchronously through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                      valid_i,
    input  fadd_op_e                  op_i,
    input  vsew_e                     fmt_i,
    input  frm_e                      frm_i,
    input  logic     [          63:0] a_i,
    input  logic     [          63:0] b_i,
    input  logic     [FADD_TAG_W-1:0] tag_i,
    output logic                      valid_o,
    output logic     [          63:0] result_o,
    output logic     [           4:0] flags_o,
    output logic     [FADD_TAG_W-1:0] tag_o
);

  localparam int unsigned SigW = 53;
  localparam int unsigned ExpW = 12;
  localparam int unsigned FieldW = 11;
  localparam int unsigned FracW = 52;
  localparam int unsigned AlignW = SigW + 3;
  localparam int unsigned SumW = AlignW + 1;
  localparam int unsigned CountW = $clog2(SumW + 1);
  localparam int unsigned ShiftW = 6;

  // fflags bits
  localparam int unsigned FlagNv = 4;
  localparam int unsigned FlagOf = 2;
  localparam int unsigned FlagNx = 0;

  typedef struct packed {
    logic              sign;
    logic [FieldW-1:0] field;
    logic [FracW-1:0]  frac;
    logic [ExpW-1:0]   exp;
    logic [SigW-1:0]   sig;
    logic infinite;
    logic              nan;
    logic              snan;
  } operand_t;

  // Fields every stage passes on
  typedef struct packed {
    logic [FADD_TAG_W-1:0] tag;
    vsew_e                 fmt;
    frm_e                  rm;
    logic                  nan;
    logic infinite;
    logic                  invalid;
    logic                  sign;
  } common_t;

  // Unpack with the fraction left-aligned
  function automatic operand_t unpack(input vsew_e fmt, input logic [63:0] value);
    operand_t unpacked;
    logic     exp_ones;
    unique case (fmt)
      SEW_16: begin
        unpacked.sign = value[15];
        unpacked.field = FieldW'(value[14:10]);
        unpacked.frac = {value[9:0], 42'b0};
        exp_ones = &value[14:10];
      end
      SEW_32: begin
        unpacked.sign = value[31];
        unpacked.field = FieldW'(value[30:23]);
        unpacked.frac = {value[22:0], 29'b0};
        exp_ones = &value[30:23];
      end
      default: begin
        unpacked.sign = value[63];
        unpacked.field = value[62:52];
        unpacked.frac = value[51:0];
        exp_ones = &value[62:52];
      end
    endcase
    unpacked.exp = (unpacked.field == '0) ? ExpW'(1) : ExpW'(unpacked.field);
    unpacked.sig = {unpacked.field != '0, unpacked.frac};
    unpacked.infinite = exp_ones && unpacked.frac == '0;
    unpacked.nan = exp_ones && unpacked.frac != '0;
    unpacked.snan = unpacked.nan && !unpacked.frac[FracW-1];
    return unpacked;
  endfunction

  // Stage 1, order and swap

  operand_t              a;
  operand_t              b;
  logic                  b_larger;
  logic                  a_below;
  logic                  take_b;
  logic                  is_add;
  logic     [  ExpW-1:0] diff_ab;
  logic     [  ExpW-1:0] diff_ba;
  logic     [  ExpW-1:0] diff;
  logic     [  ExpW-1:0] big_exp;
  logic     [  SigW-1:0] big_sig;
  logic     [  SigW-1:0] little_sig;
  common_t               s1_d;
  common_t               s1_q;
  logic                  s1_valid_q;
  logic     [  ExpW-1:0] s1_exp_q;
  logic     [  SigW-1:0] s1_big_q;
  logic     [  SigW-1:0] s1_little_q;
  logic     [ShiftW-1:0] s1_shift_q;
  logic                  s1_eff_sub_q;

  assign a = unpack(fmt_i, a_i);
  assign b = unpack(fmt_i, b_i);
  assign is_add = op_i == FADD_ADD;

  // Magnitude compare
  assign b_larger = {b.field, b.frac} > {a.field, a.frac};
  assign a_below = (a.sign != b.sign) ? a.sign : a.sign ^ b_larger;

  always_comb begin
    unique case (op_i)
      FADD_MIN: take_b = a.nan || (!b.nan && !a_below);
      FADD_MAX: take_b = a.nan || (!b.nan && a_below);
      default:  take_b = b_larger;
    endcase
  end

  assign big_exp = take_b ? b.exp : a.exp;
  assign big_sig = take_b ? b.sig : a.sig;
  assign little_sig = take_b ? a.sig : b.sig;
  assign diff_ab = a.exp - b.exp;
  assign diff_ba = b.exp - a.exp;
  assign diff = take_b ? diff_ba : diff_ab;

  always_comb begin
    s1_d.tag  = tag_i;
    s1_d.fmt  = fmt_i;
    s1_d.rm   = frm_i;
    s1_d.sign = take_b ? b.sign : a.sign;
    if (is_add) begin
      s1_d.nan = a.nan || b.nan || (a.infinite && b.infinite && a.sign != b.sign);
      s1_d.invalid = a.snan || b.snan || (a.infinite && b.infinite && a.sign != b.sign);
    end else begin
      s1_d.nan = a.nan && b.nan;
      s1_d.invalid = a.snan || b.snan;
    end
    s1_d.infinite = (take_b ? b.infinite : a.infinite) && !s1_d.nan;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= s1_d;
    s1_exp_q <= big_exp;
    s1_big_q <= big_sig;
    s1_little_q <= is_add ? little_sig : '0;
    s1_shift_q <= (diff > ExpW'(2 ** ShiftW - 1)) ? '1 : ShiftW'(diff);
    s1_eff_sub_q <= is_add && a.sign != b.sign;
  end

  // Stage 2, align and add

  logic [AlignW-1:0] shifted;
  logic [AlignW-1:0] aligned;
  logic [SigW-1:0] lost_mask;
  logic lost;
  logic [SumW-1:0] sum;
  logic added_valid;
  common_t added;
  logic [ExpW-1:0] added_exp;
  logic [SumW-1:0] added_sum;
  logic added_eff_sub;

  assign shifted = {s1_little_q, 3'b0} >> s1_shift_q;

  // Bits shifted past sticky
  always_comb begin
    for (int i = 0; i < SigW; i++) begin
      lost_mask[i] = (i + 3) < int'(s1_shift_q);
    end
  end

  assign lost = |(s1_little_q & lost_mask);
  assign aligned = {shifted[AlignW-1:1], shifted[0] | lost};

  // The big operand has zeros below its significand, so the sticky bit
  // subtracts correctly as a plain bit 0
  assign sum = {1'b0, s1_big_q, 3'b0} + ({SumW{s1_eff_sub_q}} ^ {1'b0, aligned}) +
      SumW'(s1_eff_sub_q);

  if (FADD_STAGES > 3) begin : g_sum_stage
    logic               valid_q;
    common_t            common_q;
    logic    [ExpW-1:0] exp_q;
    logic    [SumW-1:0] sum_q;
    logic               eff_sub_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= s1_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      common_q <= s1_q;
      exp_q <= s1_exp_q;
      sum_q <= sum;
      eff_sub_q <= s1_eff_sub_q;
    end

    assign added_valid = valid_q;
    assign added = common_q;
    assign added_exp = exp_q;
    assign added_sum = sum_q;
    assign added_eff_sub = eff_sub_q;
  end else begin : g_sum_direct
    assign added_valid = s1_valid_q;
    assign added = s1_q;
    assign added_exp = s1_exp_q;
    assign added_sum = sum;
    assign added_eff_sub = s1_eff_sub_q;
  end

  // Normalize, in stage 3 or with the add

  logic [SumW-1:0] limit;
  logic [CountW-1:0] lead_zeros;
  // The marker bit or a zero sum decides the count, so the empty flag goes unread
  // verilator lint_off UNUSEDSIGNAL
  logic lzc_empty;
  // verilator lint_on UNUSEDSIGNAL
  logic sum_zero;
  common_t norm_d;
  common_t norm_q;
  logic norm_valid_q;
  logic [ExpW-1:0] norm_exp_q;
  logic [SumW-1:0] norm_sig_q;

  // A marker bit stops the shift where the exponent reaches 1, which leaves
  // a tiny sum subnormal
  always_comb begin
    for (int i = 0; i < SumW; i++) begin
      limit[i] = added_exp == ExpW'(SumW - 1 - i);
    end
  end

  mvu_lzc #(
      .WIDTH(SumW)
  ) u_lzc (
      .data_i (added_sum | limit),
      .count_o(lead_zeros),
      .empty_o(lzc_empty)
  );

  assign sum_zero = added_sum == '0;

  // Exact zero sign
  always_comb begin
    norm_d = added;
    if (sum_zero && added_eff_sub) norm_d.sign = added.rm == FRM_RDN;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= added_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    norm_q <= norm_d;
    norm_exp_q <= added_exp + ExpW'(1) - ExpW'(lead_zeros);
    norm_sig_q <= added_sum << lead_zeros;
  end

  // Last stage, round and pack

  logic [SigW-1:0] keep_mask;
  logic [SigW-1:0] step;
  logic [ExpW-1:0] exp_limit;
  logic guard;
  logic sticky;
  logic lsb;
  logic round_up;
  logic to_inf;
  logic [SigW-1:0] truncated;
  logic [SigW:0] incremented;
  logic [SigW:0] rounded;
  logic [ExpW-1:0] exp_final;
  logic overflow;
  logic inexact;
  logic [63:0] result;
  logic [4:0] flags;
  logic out_valid_q;
  logic [FADD_TAG_W-1:0] out_tag_q;
  logic [63:0] out_result_q;
  logic [4:0] out_flags_q;

  // Significand in norm_sig_q[56:4], then guard and sticky bits
  always_comb begin
    unique case (norm_q.fmt)
      SEW_16: begin
        keep_mask = {{11{1'b1}}, 42'b0};
        step = SigW'(1) << 42;
        exp_limit = ExpW'(31);
        lsb = norm_sig_q[46];
        guard = norm_sig_q[45];
        sticky = |norm_sig_q[44:0];
      end
      SEW_32: begin
        keep_mask = {{24{1'b1}}, 29'b0};
        step = SigW'(1) << 29;
        exp_limit = ExpW'(255);
        lsb = norm_sig_q[33];
        guard = norm_sig_q[32];
        sticky = |norm_sig_q[31:0];
      end
      default: begin
        keep_mask = '1;
        step = SigW'(1);
        exp_limit = ExpW'(2047);
        lsb = norm_sig_q[4];
        guard = norm_sig_q[3];
        sticky = |norm_sig_q[2:0];
      end
    endcase
  end

  always_comb begin
    unique case (norm_q.rm)
      FRM_RNE: round_up = guard && (sticky || lsb);
      FRM_RDN: round_up = (guard || sticky) && norm_q.sign;
      FRM_RUP: round_up = (guard || sticky) && !norm_q.sign;
      FRM_RMM: round_up = guard;
      default: round_up = 1'b0;
    endcase
  end

  assign to_inf = norm_q.rm == FRM_RNE || norm_q.rm == FRM_RMM ||
      (norm_q.rm == FRM_RUP && !norm_q.sign) || (norm_q.rm == FRM_RDN && norm_q.sign);

  assign truncated = norm_sig_q[SumW-1-:SigW] & keep_mask;
  assign incremented = {1'b0, truncated} + {1'b0, step};
  assign rounded = round_up ? incremented : {1'b0, truncated};

  // Rounding carry out
  always_comb begin
    if (rounded[SigW]) exp_final = norm_exp_q + ExpW'(1);
    else if (rounded[SigW-1]) exp_final = norm_exp_q;
    else exp_final = '0;
  end

  assign overflow = exp_final >= exp_limit;
  assign inexact  = guard || sticky;

  // UF stays clear because an inexact sum is never tiny, as the addends and
  // the subnormals share one quantum
  always_comb begin
    logic              sign;
    logic [FieldW-1:0] field;
    logic [ FracW-1:0] frac;
    sign = norm_q.sign;
    field = exp_final[FieldW-1:0];
    frac = rounded[FracW-1:0];
    flags = '0;
    flags[FlagNv] = norm_q.invalid;
    if (norm_q.nan) begin
      sign  = 1'b0;
      field = '1;
      frac  = {1'b1, {(FracW - 1) {1'b0}}};
    end else if (norm_q.infinite) begin
      field = '1;
      frac  = '0;
    end else if (overflow) begin
      field = to_inf ? '1 : exp_limit[FieldW-1:0] - FieldW'(1);
      frac = to_inf ? '0 : '1;
      flags[FlagOf] = 1'b1;
      flags[FlagNx] = 1'b1;
    end else begin
      flags[FlagNx] = inexact;
    end
    unique case (norm_q.fmt)
      SEW_16:  result = 64'({sign, field[4:0], frac[FracW-1-:10]});
      SEW_32:  result = 64'({sign, field[7:0], frac[FracW-1-:23]});
      default: result = {sign, field, frac};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= norm_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_tag_q <= norm_q.tag;
    out_result_q <= result;
    out_flags_q <= flags;
  end

  assign valid_o = out_valid_q;
  assign result_o = out_result_q;
  assign flags_o = out_flags_q;
  assign tag_o = out_tag_q;

  `MVU_ASSERT_INIT(StagesSupported, FADD_STAGES inside {3, 4})
  `MVU_ASSERT(FormatIsFloat, valid_i |-> fmt_i != SEW_8, clk_i, rst_ni)
  `MVU_ASSERT(OpKnown, valid_i |-> op_i inside {FADD_ADD, FADD_MIN, FADD_MAX}, clk_i, rst_ni)
  `MVU_ASSERT(ModeResolved, valid_i |-> frm_i inside {FRM_RNE, FRM_RTZ, FRM_RDN, FRM_RUP, FRM_RMM},
              clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `MVU_ASSERT(ResultKnown, valid_o |-> !$isunknown({result_o, flags_o, tag_o}), clk_i, rst_ni)

endmodule
