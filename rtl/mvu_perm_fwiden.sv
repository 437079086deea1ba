// Exact FP widening of the reduction engine, as vfwcvt.f.f.v does it
`include "mvu_assert.svh"

module mvu_perm_fwiden
  import mvu_pkg::*;
(
    input  vsew_e        fmt_i,
    // The bits above the source format are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic  [63:0] value_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic  [63:0] value_o,
    output logic         invalid_o
);

  localparam int unsigned FracW = 23;
  localparam int unsigned CountW = $clog2(FracW + 1);
  localparam int unsigned WideExpW = 11;

  logic                sign;
  logic [         7:0] field;
  logic [   FracW-1:0] frac;
  logic                exp_zero;
  logic                exp_ones;
  logic [WideExpW-1:0] rebias;
  logic [  CountW-1:0] lead_zeros;
  logic [   FracW-1:0] frac_norm;
  logic [WideExpW-1:0] exp_wide;
  logic [   FracW-1:0] frac_wide;

  // Source fields, fraction left-aligned
  always_comb begin
    if (fmt_i == SEW_32) begin
      sign = value_i[31];
      field = value_i[30:23];
      frac = value_i[22:0];
      exp_ones = &value_i[30:23];
      rebias = WideExpW'(1023 - 127);
    end else begin
      sign = value_i[15];
      field = 8'(value_i[14:10]);
      frac = {value_i[9:0], 13'b0};
      exp_ones = &value_i[14:10];
      rebias = WideExpW'(127 - 15);
    end
  end

  assign exp_zero = field == '0;

  // The narrow fraction is not zero here, so the count stays below FracW
  // verilator lint_off PINCONNECTEMPTY
  mvu_lzc #(
      .WIDTH(FracW)
  ) u_lzc (
      .data_i (frac),
      .count_o(lead_zeros),
      .empty_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign frac_norm = frac << (lead_zeros + CountW'(1));

  always_comb begin
    if (exp_ones) begin
      exp_wide  = '1;
      frac_wide = (frac == '0) ? '0 : {1'b1, {(FracW - 1) {1'b0}}};
    end else if (exp_zero && frac == '0) begin
      exp_wide  = '0;
      frac_wide = '0;
    end else if (exp_zero) begin
      exp_wide  = rebias - WideExpW'(lead_zeros);
      frac_wide = frac_norm;
    end else begin
      exp_wide  = rebias + WideExpW'(field);
      frac_wide = frac;
    end
  end

  always_comb begin
    logic wide_sign;
    wide_sign = sign && !(exp_ones && frac != '0);
    if (fmt_i == SEW_32) value_o = {wide_sign, exp_wide, frac_wide, 29'b0};
    else value_o = 64'({wide_sign, exp_wide[7:0], frac_wide});
  end

  assign invalid_o = exp_ones && frac != '0 && !frac[FracW-1];

endmodule
