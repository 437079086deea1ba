// One 64-bit lane of the FMA unit: one FP64, two FP32 or four FP16 operations.
// A single 53 x 53 multiplier array serves every format. Narrower
// significands sit in separate blocks of both inputs, partial products
// across blocks are masked off, and each product lands in its own field of
// the carry-save rows. Element 0 of every format then runs on the 53-bit
// core, the second FP32 element and FP16 element 2 on the 24-bit core, and
// FP16 elements 1 and 3 on two 11-bit cores.
module mvu_fma_lane
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
(
  input  logic                 clk_i,
  input  fma_ctl_t             ctl_i,
  input  logic     [63:0]      a_i,
  input  logic     [63:0]      b_i,
  input  logic     [63:0]      c_i,
  input  vsew_e                fmt_out_i,
  output logic     [63:0]      result_o,
  output logic     [ 3:0][4:0] flags_o
);

  localparam int unsigned NumCores = 4;
  localparam int unsigned Core64 = 0;
  localparam int unsigned Core32 = 1;
  localparam int unsigned Core16Low = 2;
  localparam int unsigned Core16High = 3;
  localparam int unsigned MulW = 53;
  localparam int unsigned ProdW = 2 * MulW;

  // Multiplier blocks: FP32 elements start at bits 0 and 29, FP16 elements
  // at 0, 14, 28 and 42, so that no two products overlap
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

  // Element slot of a lane word at the destination width, zero-extended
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

  // Significand with its hidden bit, top-aligned in 53 bits
  function automatic logic [MulW-1:0] significand(input logic [62:0] raw, input vsew_e fmt);
    unique case (fmt)
      SEW_16:  return {raw[14:10] != '0, raw[9:0], 42'b0};
      SEW_32:  return {raw[30:23] != '0, raw[22:0], 29'b0};
      default: return {raw[62:52] != '0, raw[51:0]};
    endcase
  endfunction

  // Core operands

  logic [NumCores-1:0][63:0] core_m1;
  logic [NumCores-1:0][63:0] core_m2;
  logic [NumCores-1:0][63:0] core_add;

  always_comb begin
    int unsigned elem;
    for (int core = 0; core < NumCores; core++) begin
      unique case (core)
        Core64:    elem = 0;
        Core32:    elem = (ctl_i.fmt_dst == SEW_16) ? 2 : 1;
        Core16Low: elem = 1;
        default:   elem = 3;
      endcase
      core_m1[core]  = slot_of(pick(ctl_i.sel_m1, a_i, b_i, c_i), ctl_i.fmt_dst, elem);
      core_m2[core]  = slot_of(pick(ctl_i.sel_m2, a_i, b_i, c_i), ctl_i.fmt_dst, elem);
      core_add[core] = slot_of(pick(ctl_i.sel_add, a_i, b_i, c_i), ctl_i.fmt_dst, elem);
    end
  end

  // Multiplier inputs, one block per element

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

  // Row i keeps only the bits of x in the block of bit i of y
  always_comb begin
    unique case (ctl_i.fmt_dst)
      SEW_16:  block_mask = Fp16Mask;
      SEW_32:  block_mask = Fp32Mask;
      default: block_mask = '1;
    endcase
  end

  // Signs go to the cores only
  logic unused_signs;
  assign unused_signs = ^{raw_x[0][63], raw_x[1][63], raw_x[2][63], raw_x[3][63], raw_y[0][63],
                          raw_y[1][63], raw_y[2][63], raw_y[3][63]};

  logic [MulW-1:0][ProdW-1:0] pp_rows;
  logic [     2:0][ProdW-1:0] tree_rows;

  always_comb begin
    for (int row = 0; row < MulW; row++) begin
      pp_rows[row] = mul_y[row] ? (ProdW'(mul_x & block_mask[row]) << row) : '0;
    end
  end

  mvu_fma_csa #(
      .WIDTH   (ProdW),
      .ROWS_IN (MulW),
      .ROWS_OUT(3)
  ) u_tree (
      .rows_i(pp_rows),
      .rows_o(tree_rows)
  );

  // Product fields into each core's frame
  logic [2:0][105:0] rows64;
  logic [2:0][ 47:0] rows32;
  logic [2:0][ 21:0] rows16_low;
  logic [2:0][ 21:0] rows16_high;

  always_comb begin
    for (int row = 0; row < 3; row++) begin
      unique case (ctl_i.fmt_dst)
        SEW_16: begin
          rows64[row] = {tree_rows[row][21:0], 84'b0};
          rows32[row] = {tree_rows[row][2*2*Fp16Stride+:22], 26'b0};
        end
        SEW_32: begin
          rows64[row] = {tree_rows[row][47:0], 58'b0};
          rows32[row] = tree_rows[row][2*Fp32Second+:48];
        end
        default: begin
          rows64[row] = tree_rows[row];
          rows32[row] = '0;
        end
      endcase
      rows16_low[row]  = tree_rows[row][2*Fp16Stride+:22];
      rows16_high[row] = tree_rows[row][2*3*Fp16Stride+:22];
    end
  end

  // Cores

  logic [NumCores-1:0][63:0] core_result;
  logic [NumCores-1:0][ 4:0] core_flags;

  mvu_fma_core #(
      .P(53)
  ) u_core64 (
      .clk_i      (clk_i),
      .ctl_i      (ctl_i),
      .m1_i       (core_m1[Core64]),
      .m2_i       (core_m2[Core64]),
      .add_i      (core_add[Core64]),
      .prod_rows_i(rows64),
      .result_o   (core_result[Core64]),
      .flags_o    (core_flags[Core64])
  );

  mvu_fma_core #(
      .P(24)
  ) u_core32 (
      .clk_i      (clk_i),
      .ctl_i      (ctl_i),
      .m1_i       (core_m1[Core32]),
      .m2_i       (core_m2[Core32]),
      .add_i      (core_add[Core32]),
      .prod_rows_i(rows32),
      .result_o   (core_result[Core32]),
      .flags_o    (core_flags[Core32])
  );

  mvu_fma_core #(
      .P(11)
  ) u_core16_low (
      .clk_i      (clk_i),
      .ctl_i      (ctl_i),
      .m1_i       (core_m1[Core16Low]),
      .m2_i       (core_m2[Core16Low]),
      .add_i      (core_add[Core16Low]),
      .prod_rows_i(rows16_low),
      .result_o   (core_result[Core16Low]),
      .flags_o    (core_flags[Core16Low])
  );

  mvu_fma_core #(
      .P(11)
  ) u_core16_high (
      .clk_i      (clk_i),
      .ctl_i      (ctl_i),
      .m1_i       (core_m1[Core16High]),
      .m2_i       (core_m2[Core16High]),
      .add_i      (core_add[Core16High]),
      .prod_rows_i(rows16_high),
      .result_o   (core_result[Core16High]),
      .flags_o    (core_flags[Core16High])
  );

  // Results back into element slots
  always_comb begin
    flags_o = '0;
    unique case (fmt_out_i)
      SEW_16: begin
        result_o = {
          core_result[Core16High][15:0],
          core_result[Core32][15:0],
          core_result[Core16Low][15:0],
          core_result[Core64][15:0]
        };
        flags_o[0] = core_flags[Core64];
        flags_o[1] = core_flags[Core16Low];
        flags_o[2] = core_flags[Core32];
        flags_o[3] = core_flags[Core16High];
      end
      SEW_32: begin
        result_o   = {core_result[Core32][31:0], core_result[Core64][31:0]};
        flags_o[0] = core_flags[Core64];
        flags_o[1] = core_flags[Core32];
      end
      default: begin
        result_o   = core_result[Core64];
        flags_o[0] = core_flags[Core64];
      end
    endcase
  end

endmodule
