// One 64-bit lane of the FMA unit, with one FP64, two FP32 or four FP16
// operations. A single 53 x 53 multiplier array serves every format.
// Narrower significands sit in separate blocks of both inputs and partial
// products across blocks are masked off, so each product lands in its own
// field of the two carry-save rows that the segmented core picks up.
module mvu_fma_lane
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
(
    input  logic                 clk_i,
    input  fma_ctl_t             ctl_i,
    input  logic     [63:0]      a_i,
    input  logic     [63:0]      b_i,
    input  logic     [63:0]      c_i,
    output logic     [63:0]      result_o,
    output logic     [ 3:0][4:0] flags_o
);

  localparam int unsigned MulW = 53;
  localparam int unsigned ProdW = 2 * MulW;

  // FP32 blocks start at bits 0 and 29 and FP16 blocks at 0, 14, 28 and 42,
  // which keeps the products apart
  localparam int unsigned Fp32Second = 29;
  localparam int unsigned Fp16Stride = 14;

  function automatic logic [MulW-1:0][MulW-1:0] block_masks(input int unsigned width);
    logic [MulW-1:0][MulW-1:0] masks;
    for (int row = 0; row < MulW; row++) begin
      for (int bit_index = 0; bit_index < MulW; bit_index++) begin
        masks[row][bit_index] = (width == 16) ?
            (bit_index / Fp16Stride) == (row / Fp16Stride) :
            (bit_index >= Fp32Second) == (row >= Fp32Second);
      end
    end
    return masks;
  endfunction

  localparam logic [MulW-1:0][MulW-1:0] Fp16Mask = block_masks(16);
  localparam logic [MulW-1:0][MulW-1:0] Fp32Mask = block_masks(32);

  // Element slot, zero-extended
  function automatic logic [63:0] slot_of(input logic [63:0] word, input vsew_e fmt,
                                          input int unsigned elem);
    unique case (fmt)
      SEW_16:  return 64'(word[16*elem+:16]);
      SEW_32:  return 64'(word[32*(elem%2)+:32]);
      default: return word;
    endcase
  endfunction

  function automatic logic [63:0] pick(input fma_src_e sel, input logic [63:0] a,
                                       input logic [63:0] b, input logic [63:0] c);
    unique case (sel)
      FSRC_A:  return a;
      FSRC_B:  return b;
      default: return c;
    endcase
  endfunction

  // Top-aligned significand with hidden bit
  function automatic logic [MulW-1:0] significand(input logic [62:0] raw, input vsew_e fmt);
    unique case (fmt)
      SEW_16:  return {raw[14:10] != '0, raw[9:0], 42'b0};
      SEW_32:  return {raw[30:23] != '0, raw[22:0], 29'b0};
      default: return {raw[62:52] != '0, raw[51:0]};
    endcase
  endfunction

  // Multiplier inputs

  logic [MulW-1:0] mul_x, mul_y;
  logic [MulW-1:0][MulW-1:0] block_mask;

  logic [3:0][63:0] raw_x, raw_y;

  always_comb begin
    logic [3:0][MulW-1:0] sig_x, sig_y;
    for (int elem = 0; elem < 4; elem++) begin
      raw_x[elem] = slot_of(pick(ctl_i.sel_m1, a_i, b_i, c_i), ctl_i.fmt_dst, elem);
      raw_y[elem] = slot_of(pick(ctl_i.sel_m2, a_i, b_i, c_i), ctl_i.fmt_dst, elem);
      sig_x[elem] = significand(raw_x[elem][62:0], ctl_i.fmt_m1);
      sig_y[elem] = (ctl_i.sel_m2 == FSRC_CONST) ? {1'b1, (MulW - 1)'(0)} :
          significand(raw_y[elem][62:0], ctl_i.fmt_m2);
    end

    mul_x = '0;
    mul_y = '0;
    unique case (ctl_i.fmt_dst)
      SEW_16: begin
        for (int elem = 0; elem < 4; elem++) begin
          mul_x[Fp16Stride*elem+:11] = sig_x[elem][MulW-1-:11];
          mul_y[Fp16Stride*elem+:11] = sig_y[elem][MulW-1-:11];
        end
      end
      SEW_32: begin
        mul_x = {sig_x[1][MulW-1-:24], 5'b0, sig_x[0][MulW-1-:24]};
        mul_y = {sig_y[1][MulW-1-:24], 5'b0, sig_y[0][MulW-1-:24]};
      end
      default: begin
        mul_x = sig_x[0];
        mul_y = sig_y[0];
      end
    endcase
  end

  // Cross-block partial product masks
  always_comb begin
    unique case (ctl_i.fmt_dst)
      SEW_16:  block_mask = Fp16Mask;
      SEW_32:  block_mask = Fp32Mask;
      default: block_mask = '1;
    endcase
  end

  // Signs used by cores only
  logic unused_signs;
  assign unused_signs = ^{raw_x[0][63], raw_x[1][63], raw_x[2][63], raw_x[3][63], raw_y[0][63],
                          raw_y[1][63], raw_y[2][63], raw_y[3][63]};

  logic [MulW-1:0][ MulW-1:0] pp_rows;
  logic [     1:0][ProdW-1:0] tree_rows;

  always_comb begin
    for (int row = 0; row < MulW; row++) begin
      pp_rows[row] = mul_y[row] ? (mul_x & block_mask[row]) : '0;
    end
  end

  mvu_fma_csa #(
      .WIDTH   (ProdW),
      .ROWS_IN (MulW),
      .ROWS_OUT(2),
      .ROW_W   (MulW),
      .ROW_STEP(1)
  ) u_tree (
      .rows_i(pp_rows),
      .rows_o(tree_rows)
  );

  mvu_fma_core u_core (
      .clk_i      (clk_i),
      .ctl_i      (ctl_i),
      .m1_i       (pick(ctl_i.sel_m1, a_i, b_i, c_i)),
      .m2_i       (pick(ctl_i.sel_m2, a_i, b_i, c_i)),
      .add_i      (pick(ctl_i.sel_add, a_i, b_i, c_i)),
      .prod_rows_i(tree_rows),
      .result_o   (result_o),
      .flags_o    (flags_o)
  );

endmodule
