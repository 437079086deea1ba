// Radix-4 Booth partial products and carry-save tree of one lane. Element j
// of width w owns product bits 2wj to 2wj + 2w - 1, and every row stays inside
// the region of its element, so one 64x64 array serves all four widths. We
// keep regions apart by killing the carries that would enter the next region.
`include "mvu_assert.svh"

module mvu_imul_tree
  import mvu_pkg::*;
(
  input  vsew_e                width_i,
  input  logic  [  LANE_W-1:0] multiplicand_i,
  input  logic                 multiplicand_signed_i,
  input  logic  [  LANE_W-1:0] multiplier_i,
  input  logic                 multiplier_signed_i,
  input  logic  [2*LANE_W-1:0] addend_i,
  output logic  [2*LANE_W-1:0] sum_o,
  output logic  [2*LANE_W-1:0] carry_o
);

  localparam int unsigned ProdW = 2 * LANE_W;
  localparam int unsigned NumDigits = LANE_W / 2;
  localparam int unsigned NumWidths = 4;
  localparam int unsigned NumRows = NumDigits + 4;

  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned rows;
    rows = NumRows;
    for (int unsigned level = 0; level < levels; level++) begin
      rows = (rows / 3) * 2 + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned count_levels();
    int unsigned levels;
    levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned NumLevels = count_levels();

  // Each non-final row carries an inverted sign bit in place of its sign
  // extension. The constant below adds back what that trick leaves out, once
  // per region.
  function automatic logic [ProdW-1:0] sign_constant(input int unsigned elem_w);
    logic [ProdW-1:0] region;
    logic [ProdW-1:0] result;
    region = '0;
    for (int unsigned t = 0; t + 1 < elem_w / 2; t++) begin
      region = region + (ProdW'(1) << (elem_w + 2 + 2 * t));
    end
    region = -region;
    if (2 * elem_w < ProdW) begin
      region &= (ProdW'(1) << (2 * elem_w)) - 1;
    end
    result = '0;
    for (int unsigned r = 0; r < ProdW / (2 * elem_w); r++) begin
      result |= region << (2 * elem_w * r);
    end
    return result;
  endfunction

  function automatic logic [ProdW-1:0] region_starts(input int unsigned elem_w);
    logic [ProdW-1:0] result;
    result = '0;
    for (int unsigned r = 1; r < ProdW / (2 * elem_w); r++) begin
      result[2*elem_w*r] = 1'b1;
    end
    return result;
  endfunction

  // Booth digits
  logic [LANE_W:0] multiplier_ext;
  logic [NumDigits-1:0] digit_one;
  logic [NumDigits-1:0] digit_two;
  logic [NumDigits-1:0] digit_neg;

  assign multiplier_ext = {multiplier_i, 1'b0};

  always_comb begin
    for (int k = 0; k < NumDigits; k++) begin
      logic start;
      logic low;
      logic mid;
      logic high;
      unique case (width_i)
        SEW_8:   start = (k % 4) == 0;
        SEW_16:  start = (k % 8) == 0;
        SEW_32:  start = (k % 16) == 0;
        default: start = (k == 0);
      endcase
      low = multiplier_ext[2*k] && !start;
      mid = multiplier_ext[2*k+1];
      high = multiplier_ext[2*k+2];
      digit_one[k] = mid ^ low;
      digit_two[k] = (high && !mid && !low) || (!high && mid && low);
      digit_neg[k] = high;
    end
  end

  // Rows at each width
  logic [ProdW-1:0] rows_at_width[NumWidths][NumRows];

  for (genvar wi = 0; wi < NumWidths; wi++) begin : g_width
    localparam int unsigned ElemW = 8 << wi;
    localparam int unsigned FieldW = ElemW + 2;

    logic [ProdW-1:0] negation;
    logic [ProdW-1:0] correction;

    for (genvar k = 0; k < NumDigits; k++) begin : g_digit
      localparam int unsigned Low = (2 * k / ElemW) * ElemW;
      localparam int unsigned Offset = 2 * k + Low;
      localparam bit Last = (2 * k + 2 == Low + ElemW);

      logic              extension;
      logic [FieldW-1:0] once;
      logic [FieldW-1:0] twice;
      logic [FieldW-1:0] partial;

      assign extension = multiplicand_signed_i && multiplicand_i[Low+ElemW-1];
      assign once = {extension, extension, multiplicand_i[Low+:ElemW]};
      assign twice = {once[FieldW-2:0], 1'b0};
      assign partial = (({FieldW{digit_one[k]}} & once) | ({FieldW{digit_two[k]}} & twice)) ^
          {FieldW{digit_neg[k]}};

      if (Last) begin : g_last
        assign rows_at_width[wi][k] = ProdW'(partial) << Offset;
      end else begin : g_inner
        assign rows_at_width[wi][k] = ProdW'({!partial[FieldW-1], partial}) << Offset;
      end

    end

    always_comb begin
      negation = '0;
      for (int k = 0; k < NumDigits; k++) begin
        negation[2*k+(2*k/ElemW)*ElemW] = digit_neg[k];
      end
    end

    // An unsigned multiplier with its top bit set reads as negative in Booth
    // form, so the multiplicand is added once more at weight 2^w
    for (genvar elem = 0; elem < LANE_W / ElemW; elem++) begin : g_elem
      logic fix;
      assign fix = !multiplier_signed_i && multiplier_i[elem*ElemW+ElemW-1];
      assign correction[2*ElemW*elem+:ElemW] = '0;
      assign correction[2*ElemW*elem+ElemW+:ElemW] = fix ? multiplicand_i[elem*ElemW+:ElemW] : '0;
    end

    assign rows_at_width[wi][NumDigits]   = negation;
    assign rows_at_width[wi][NumDigits+1] = correction;
    assign rows_at_width[wi][NumDigits+2] = sign_constant(ElemW);
    assign rows_at_width[wi][NumDigits+3] = addend_i;
  end

  // Carry-save tree
  logic [ProdW-1:0] kill_by_width[NumWidths];
  logic [ProdW-1:0] kill;
  logic [ProdW-1:0] first_rows   [  NumRows];

  for (genvar wi = 0; wi < NumWidths; wi++) begin : g_kill
    assign kill_by_width[wi] = region_starts(8 << wi);
  end

  assign kill = kill_by_width[width_i];
  assign first_rows = rows_at_width[width_i];

  for (genvar level = 0; level < NumLevels; level++) begin : g_level
    localparam int unsigned Inputs = rows_after(level);
    localparam int unsigned Groups = Inputs / 3;
    localparam int unsigned Outputs = rows_after(level + 1);

    logic [ProdW-1:0] in_rows [ Inputs];
    logic [ProdW-1:0] out_rows[Outputs];

    if (level == 0) begin : g_source
      for (genvar row = 0; row < Inputs; row++) begin : g_row
        assign in_rows[row] = first_rows[row];
      end
    end else begin : g_source
      assign in_rows = g_level[level-1].out_rows;
    end

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [ProdW-1:0] x;
      logic [ProdW-2:0] majority;
      assign x = in_rows[3*group] ^ in_rows[3*group+1] ^ in_rows[3*group+2];
      assign majority = (in_rows[3*group][ProdW-2:0] & in_rows[3*group+1][ProdW-2:0]) |
          (in_rows[3*group][ProdW-2:0] & in_rows[3*group+2][ProdW-2:0]) |
          (in_rows[3*group+1][ProdW-2:0] & in_rows[3*group+2][ProdW-2:0]);
      assign out_rows[2*group] = x;
      assign out_rows[2*group+1] = {majority, 1'b0} & ~kill;
    end

    for (genvar row = 3 * Groups; row < Inputs; row++) begin : g_pass
      assign out_rows[row-Groups] = in_rows[row];
    end
  end

  assign sum_o   = g_level[NumLevels-1].out_rows[0];
  assign carry_o = g_level[NumLevels-1].out_rows[1];

  `MVU_ASSERT_INIT(TreeEndsInTwoRows, rows_after(NumLevels) == 2)

endmodule
