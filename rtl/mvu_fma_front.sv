// First stage of one FMA element of precision P (53, 24 or 11 bits). It
// unpacks the operands, resolves the special cases and places the addend
// against the product in the element's sum window of 3P+4 bits. The outputs
// are registered and feed the element's section of the shared datapath.
module mvu_fma_front
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
#(
    parameter  int unsigned P   = 53,
    localparam int unsigned ShW = $clog2(3 * P + 5),
    localparam int unsigned TzW = $clog2(P + 1)
) (
    input  logic                clk_i,
    input  fma_ctl_t            ctl_i,
    input  logic      [   63:0] m1_i,
    input  logic      [   63:0] m2_i,
    input  logic      [   63:0] add_i,
    output logic      [  P-1:0] sig_c_o,
    output logic      [ShW-1:0] shamt_o,
    output logic      [TzW-1:0] tz_o,
    output fma_elem_t           elem_o
);

  localparam int unsigned W = 3 * P + 4;
  localparam int unsigned LzPW = $clog2(P + 1);

  typedef struct packed {
    logic           sign;
    fma_exp_t       exp;
    logic [P-1:0]   sig;
    logic           zero;
    logic infinite;
    logic           nan;
    logic           snan;
  } operand_t;

  // Narrowed format decode
  function automatic vsew_e elem_fmt(input vsew_e fmt);
    if (P < 24) begin
      return SEW_16;
    end else if (P < 53 && fmt == SEW_64) begin
      return SEW_32;
    end
    return fmt;
  endfunction

  // The value is sig * 2^(exp - (P-1)), and a subnormal keeps exp at emin
  function automatic operand_t unpack(input logic [63:0] raw, input vsew_e fmt);
    operand_t        value;
    logic     [10:0] biased;
    logic     [51:0] frac;
    logic            top_exp;
    fma_exp_t        bias;
    unique case (elem_fmt(
        fmt
    ))
      SEW_16: begin
        value.sign = raw[15];
        biased = 11'(raw[14:10]);
        frac = {raw[9:0], 42'b0};
        top_exp = &raw[14:10];
        bias = fma_exp_t'(15);
      end
      SEW_32: begin
        value.sign = raw[31];
        biased = 11'(raw[30:23]);
        frac = {raw[22:0], 29'b0};
        top_exp = &raw[30:23];
        bias = fma_exp_t'(127);
      end
      default: begin
        value.sign = raw[63];
        biased = raw[62:52];
        frac = raw[51:0];
        top_exp = &raw[62:52];
        bias = fma_exp_t'(1023);
      end
    endcase
    value.zero = (biased == '0) && (frac == '0);
    value.infinite = top_exp && (frac == '0);
    value.nan = top_exp && (frac != '0);
    value.snan = value.nan && !frac[51];
    value.exp = (biased == '0) ? fma_exp_t'(1) - bias : fma_exp_t'(biased) - bias;
    value.sig = {biased != '0, frac[51-:P-1]};
    return value;
  endfunction

  operand_t op_a, op_b, op_c;
  logic sign_prod, sign_add, eff_sub;
  logic res_nan, res_inf, inf_sign, invalid, prod_zero;
  fma_exp_t exp_prod, exp_diff, exp_ref;
  logic [ShW-1:0] shamt;
  logic addend_off;
  logic [TzW-1:0] addend_tz;

  operand_t addend_raw;
  logic [LzPW-1:0] addend_lz;
  logic addend_norm;
  logic addend_raw_empty;

  assign addend_raw = unpack(add_i, ctl_i.fmt_add);

  mvu_lzc #(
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
    // Only the exponent and class of the constant 1.0 are used here because
    // the lane puts its significand into the array
    if (ctl_i.sel_m2 == FSRC_CONST) begin
      op_b = '0;
    end

    // Normalize a widened addend that was subnormal in its own format,
    // because the addend-anchored case below needs a full-precision addend.
    addend_norm = (elem_fmt(ctl_i.fmt_add) != elem_fmt(ctl_i.fmt_dst)) && !op_c.sig[P-1] &&
        !op_c.zero;
    if (addend_norm) begin
      op_c.sig = op_c.sig << addend_lz;
      op_c.exp = op_c.exp - fma_exp_t'(addend_lz);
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

    // Addend placement. An addend more than P+3 bits above the product goes
    // to the top of the window, because below its round bit the product acts
    // only as a sticky bit. A zero product takes the same path.
    exp_prod = op_a.exp + op_b.exp;
    exp_diff = op_c.exp - exp_prod;
    addend_off = 1'b0;
    exp_ref = exp_prod;
    shamt = '0;
    if (op_c.zero) begin
      addend_off = 1'b1;
    end else if (prod_zero || exp_diff >= fma_exp_t'(P + 3)) begin
      exp_ref = op_c.exp - fma_exp_t'(P + 3);
    end else if (exp_diff <= -fma_exp_t'(2 * P + 1)) begin
      shamt = ShW'(W);
    end else begin
      shamt = ShW'(fma_exp_t'(P + 3) - exp_diff);
    end
  end

  // Addend trailing zeros
  logic [P-1:0] addend_rev;
  logic         addend_empty;

  always_comb begin
    for (int i = 0; i < P; i++) begin
      addend_rev[i] = addend_raw.sig[P-1-i];
    end
  end

  mvu_lzc #(
      .WIDTH(P)
  ) u_tz (
      .data_i (addend_rev),
      .count_o(addend_tz),
      .empty_o(addend_empty)
  );

  // Stage 1 register
  always_ff @(posedge clk_i) begin
    sig_c_o <= addend_off ? '0 : op_c.sig;
    shamt_o <= shamt;
    tz_o <= addend_norm ? addend_tz + TzW'(addend_lz) : addend_tz;
    elem_o.addend_off <= addend_off;
    elem_o.sign_prod <= sign_prod;
    elem_o.eff_sub <= eff_sub;
    elem_o.nan <= res_nan;
    elem_o.infinite <= res_inf;
    elem_o.inf_sign <= inf_sign;
    elem_o.invalid <= invalid;
    elem_o.both_zero <= prod_zero && op_c.zero;
    elem_o.exp <= exp_ref;
  end

  // Significands routed by the lane
  logic unused_bits;
  assign unused_bits = ^{addend_empty, addend_raw_empty, ctl_i.sel_m1, ctl_i.rm, op_a.sig, op_b.sig};

endmodule
