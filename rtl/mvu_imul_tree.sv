// Radix-4 Booth partial products and carry-save tree of one lane. Element j
// of width w owns product bits 2wj to 2wj + 2w - 1. Booth row k multiplies
// the multiplicand element that holds multiplier bit 2k at its own bit
// positions, so every row lands at bit 2k and one array serves all four
// widths. Carries that would enter the next region are killed.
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
  localparam int unsigned NumChunks = LANE_W / 8;
  localparam int unsigned DigitsPerChunk = 4;
  localparam int unsigned SpanW = LANE_W + 3;
  localparam int unsigned NumRows = NumDigits + 2;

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

  // Bits of the chunk's element
  function automatic logic [SpanW-1:0] inside_mask(input int unsigned elem_w,
                                                   input int unsigned chunk);
    logic [SpanW-1:0] result;
    int unsigned low;
    low = (8 * chunk / elem_w) * elem_w;
    result = '0;
    for (int unsigned p = low; p < low + elem_w; p++) result[p] = 1'b1;
    return result;
  endfunction

  // One bit above that element
  function automatic logic [SpanW-1:0] above_mask(
      input int unsigned elem_w, input int unsigned chunk, input int unsigned distance);
    logic [SpanW-1:0] result;
    int unsigned low;
    low = (8 * chunk / elem_w) * elem_w;
    result = '0;
    result[low+elem_w+distance] = 1'b1;
    return result;
  endfunction

  logic [NumWidths-1:0] width_hot;

  assign width_hot = NumWidths'(1) << width_i;

  // Booth digits
  // A zero digit read as -0 (111) is turned into +0, so the negation bit
  // never has to undo an all-ones row.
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
      digit_neg[k] = high && !(mid && low);
    end
  end

  // Operand of each chunk of four rows
  // The element is kept at its own position and extended by two sign bits
  // above its top. The field marks the w + 2 bits a row may set.
  logic [SpanW-1:0] once_of_chunk     [NumChunks];
  logic [SpanW-1:0] twice_of_chunk    [NumChunks];
  logic [SpanW-1:0] once_inv_of_chunk [NumChunks];
  logic [SpanW-1:0] twice_inv_of_chunk[NumChunks];

  for (genvar chunk = 0; chunk < NumChunks; chunk++) begin : g_chunk
    logic [SpanW-1:0] in_element;
    logic [SpanW-1:0] first_above;
    logic [SpanW-1:0] second_above;
    logic [SpanW-1:0] operand;
    logic [SpanW-1:0] field;
    logic [SpanW-1:0] sign_one;
    logic [SpanW-1:0] sign_two;

    always_comb begin
      in_element   = '0;
      first_above  = '0;
      second_above = '0;
      for (int wi = 0; wi < NumWidths; wi++) begin
        in_element |= inside_mask(8 << wi, chunk) & {SpanW{width_hot[wi]}};
        first_above |= above_mask(8 << wi, chunk, 0) & {SpanW{width_hot[wi]}};
        second_above |= above_mask(8 << wi, chunk, 1) & {SpanW{width_hot[wi]}};
      end
    end

    assign sign_one = SpanW'(multiplicand_i) << 1;
    assign sign_two = SpanW'(multiplicand_i) << 2;
    assign operand = (in_element & SpanW'(multiplicand_i)) |
        ({SpanW{multiplicand_signed_i}} & ((first_above & sign_one) | (second_above & sign_two)));
    assign field = in_element | first_above | second_above;
    assign once_of_chunk[chunk] = operand;
    assign twice_of_chunk[chunk] = (operand << 1) & field;
    assign once_inv_of_chunk[chunk] = ~operand & field;
    assign twice_inv_of_chunk[chunk] = ~(operand << 1) & field;
  end

  // Partial product rows
  logic [ProdW-1:0] first_rows[NumRows];

  for (genvar k = 0; k < NumDigits; k++) begin : g_digit
    localparam int unsigned Chunk = k / DigitsPerChunk;

    logic             pick_once;
    logic             pick_twice;
    logic             pick_once_inv;
    logic             pick_twice_inv;
    logic [SpanW-1:0] partial;
    logic [SpanW-1:0] top;
    logic [SpanW-1:0] row;

    // Inverted sign bit above the field, except on the element's last row
    always_comb begin
      top = '0;
      for (int wi = 0; wi < NumWidths; wi++) begin
        if ((2 * k + 2) % (8 << wi) != 0) begin
          top |= above_mask(8 << wi, Chunk, 2) & {SpanW{width_hot[wi]}};
        end
      end
    end

    // Both polarities come from the chunk, so a row bit is one AND-OR
    assign pick_once = digit_one[k] && !digit_neg[k];
    assign pick_twice = digit_two[k] && !digit_neg[k];
    assign pick_once_inv = digit_one[k] && digit_neg[k];
    assign pick_twice_inv = digit_two[k] && digit_neg[k];
    assign partial = ({SpanW{pick_once}} & once_of_chunk[Chunk]) |
        ({SpanW{pick_twice}} & twice_of_chunk[Chunk]) |
        ({SpanW{pick_once_inv}} & once_inv_of_chunk[Chunk]) |
        ({SpanW{pick_twice_inv}} & twice_inv_of_chunk[Chunk]);
    assign row = partial | (top & ~(partial << 1));
    assign first_rows[k] = ProdW'(row) << (2 * k);
  end

  // Negation bits, unsigned fix-up, sign constant and addend
  logic [ProdW-1:0] negation;
  logic [ProdW-1:0] correction;
  logic [ProdW-1:0] constant;
  logic [ProdW-1:0] kill;

  always_comb begin
    negation = '0;
    correction = '0;
    constant = '0;
    kill = '0;
    for (int wi = 0; wi < NumWidths; wi++) begin
      int unsigned elem_w;
      elem_w = 8 << wi;
      if (width_hot[wi]) begin
        for (int k = 0; k < NumDigits; k++) begin
          negation[2*k+(2*k/elem_w)*elem_w] = digit_neg[k];
        end

        // An unsigned multiplier with its top bit set reads as negative in
        // Booth form, so the multiplicand is added once more at weight 2^w
        for (int elem = 0; elem < LANE_W / elem_w; elem++) begin
          if (!multiplier_signed_i && multiplier_i[elem*elem_w+elem_w-1]) begin
            for (int t = 0; t < elem_w; t++) begin
              correction[2*elem_w*elem+elem_w+t] = multiplicand_i[elem*elem_w+t];
            end
          end
        end
      end
      constant |= sign_constant(elem_w) & {ProdW{width_hot[wi]}};
      kill |= region_starts(elem_w) & {ProdW{width_hot[wi]}};
    end
  end

  // Negation bits fall in the low half of a region and the fix-up in the
  // high half. The addend sits in the low half and the sign constant has no
  // bit below w + 2, so each pair shares a row.
  assign first_rows[NumDigits]   = negation | correction;
  assign first_rows[NumDigits+1] = constant | addend_i;

  // Carry-save tree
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
