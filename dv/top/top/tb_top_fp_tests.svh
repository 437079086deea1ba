// FP tests of tb_top, reached from run_test for names it does not know

  // OPFVV / OPFVF funct6
  localparam bit [5:0] FP6_VFADD = 6'b000000;
  localparam bit [5:0] FP6_VFSUB = 6'b000010;
  localparam bit [5:0] FP6_VFMIN = 6'b000100;
  localparam bit [5:0] FP6_VFMAX = 6'b000110;
  localparam bit [5:0] FP6_VFSGNJ = 6'b001000;
  localparam bit [5:0] FP6_VFSGNJN = 6'b001001;
  localparam bit [5:0] FP6_VFSGNJX = 6'b001010;
  localparam bit [5:0] FP6_VFUNARY0 = 6'b010010;
  localparam bit [5:0] FP6_VFUNARY1 = 6'b010011;
  localparam bit [5:0] FP6_VMFEQ = 6'b011000;
  localparam bit [5:0] FP6_VMFLE = 6'b011001;
  localparam bit [5:0] FP6_VMFLT = 6'b011011;
  localparam bit [5:0] FP6_VMFNE = 6'b011100;
  localparam bit [5:0] FP6_VMFGT = 6'b011101;
  localparam bit [5:0] FP6_VMFGE = 6'b011111;
  localparam bit [5:0] FP6_VFDIV = 6'b100000;
  localparam bit [5:0] FP6_VFRDIV = 6'b100001;
  localparam bit [5:0] FP6_VFMUL = 6'b100100;
  localparam bit [5:0] FP6_VFRSUB = 6'b100111;
  localparam bit [5:0] FP6_VFMADD = 6'b101000;
  localparam bit [5:0] FP6_VFNMADD = 6'b101001;
  localparam bit [5:0] FP6_VFMSUB = 6'b101010;
  localparam bit [5:0] FP6_VFNMSUB = 6'b101011;
  localparam bit [5:0] FP6_VFMACC = 6'b101100;
  localparam bit [5:0] FP6_VFNMACC = 6'b101101;
  localparam bit [5:0] FP6_VFMSAC = 6'b101110;
  localparam bit [5:0] FP6_VFNMSAC = 6'b101111;
  localparam bit [5:0] FP6_VFWADD = 6'b110000;
  localparam bit [5:0] FP6_VFWSUB = 6'b110010;
  localparam bit [5:0] FP6_VFWADDW = 6'b110100;
  localparam bit [5:0] FP6_VFWSUBW = 6'b110110;
  localparam bit [5:0] FP6_VFWMUL = 6'b111000;
  localparam bit [5:0] FP6_VFWMACC = 6'b111100;
  localparam bit [5:0] FP6_VFWNMACC = 6'b111101;
  localparam bit [5:0] FP6_VFWMSAC = 6'b111110;
  localparam bit [5:0] FP6_VFWNMSAC = 6'b111111;

  // FP operands take the upper half of the data pages, results pages 9 to 15.
  // Operands are written when the program is built, not when it runs, so
  // every fill gets its own 2 KiB and a load sees the values of its own fill.
  localparam bit [63:0] FP_DATA = VA_DATA + 64'h1_0000;
  localparam int FP_DATA_BYTES = 64 * 1024;
  localparam bit [63:0] FP_OUT = VA_DATA + 64'h9000;
  localparam int FP_OUT_BYTES = 28 * 1024;

  typedef enum int {
    FP_SINGLE,
    FP_WIDE,
    FP_WIDE_W,
    FP_MASK,
    FP_UNARY,
    FP_UNARY_WIDE,
    FP_UNARY_NARROW
  } fp_shape_e;

  typedef struct {
    string     name;
    bit [5:0]  funct6;
    bit [1:0]  forms;     // bit 0 .vv, bit 1 .vf
    fp_shape_e shape;
    bit [4:0]  selector;  // vs1 field of the unary forms
    bit        fdiv;
  } fp_op_t;

  fp_op_t fp_ops[$] = '{
      '{"vfadd", FP6_VFADD, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfsub", FP6_VFSUB, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfrsub", FP6_VFRSUB, 2'b10, FP_SINGLE, 5'd0, 1'b0},
      '{"vfmul", FP6_VFMUL, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfmacc", FP6_VFMACC, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfnmacc", FP6_VFNMACC, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfmsac", FP6_VFMSAC, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfnmsac", FP6_VFNMSAC, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfmadd", FP6_VFMADD, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfnmadd", FP6_VFNMADD, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfmsub", FP6_VFMSUB, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfnmsub", FP6_VFNMSUB, 2'b11, FP_SINGLE, 5'd0, 1'b0},
      '{"vfwadd", FP6_VFWADD, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfwsub", FP6_VFWSUB, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfwadd.w", FP6_VFWADDW, 2'b11, FP_WIDE_W, 5'd0, 1'b0},
      '{"vfwsub.w", FP6_VFWSUBW, 2'b11, FP_WIDE_W, 5'd0, 1'b0},
      '{"vfwmul", FP6_VFWMUL, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfwmacc", FP6_VFWMACC, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfwnmacc", FP6_VFWNMACC, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfwmsac", FP6_VFWMSAC, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfwnmsac", FP6_VFWNMSAC, 2'b11, FP_WIDE, 5'd0, 1'b0},
      '{"vfdiv", FP6_VFDIV, 2'b11, FP_SINGLE, 5'd0, 1'b1},
      '{"vfrdiv", FP6_VFRDIV, 2'b10, FP_SINGLE, 5'd0, 1'b1},
      '{"vfmin", FP6_VFMIN, 2'b11, FP_SINGLE, 5'd0, 1'b1},
      '{"vfmax", FP6_VFMAX, 2'b11, FP_SINGLE, 5'd0, 1'b1},
      '{"vfsgnj", FP6_VFSGNJ, 2'b11, FP_SINGLE, 5'd0, 1'b1},
      '{"vfsgnjn", FP6_VFSGNJN, 2'b11, FP_SINGLE, 5'd0, 1'b1},
      '{"vfsgnjx", FP6_VFSGNJX, 2'b11, FP_SINGLE, 5'd0, 1'b1},
      '{"vmfeq", FP6_VMFEQ, 2'b11, FP_MASK, 5'd0, 1'b1},
      '{"vmfle", FP6_VMFLE, 2'b11, FP_MASK, 5'd0, 1'b1},
      '{"vmflt", FP6_VMFLT, 2'b11, FP_MASK, 5'd0, 1'b1},
      '{"vmfne", FP6_VMFNE, 2'b11, FP_MASK, 5'd0, 1'b1},
      '{"vmfgt", FP6_VMFGT, 2'b10, FP_MASK, 5'd0, 1'b1},
      '{"vmfge", FP6_VMFGE, 2'b10, FP_MASK, 5'd0, 1'b1},
      '{"vfsqrt.v", FP6_VFUNARY1, 2'b01, FP_UNARY, 5'd0, 1'b1},
      '{"vfrsqrt7.v", FP6_VFUNARY1, 2'b01, FP_UNARY, 5'd4, 1'b1},
      '{"vfrec7.v", FP6_VFUNARY1, 2'b01, FP_UNARY, 5'd5, 1'b1},
      '{"vfclass.v", FP6_VFUNARY1, 2'b01, FP_UNARY, 5'd16, 1'b1},
      '{"vfcvt.xu.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY, 5'd0, 1'b1},
      '{"vfcvt.x.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY, 5'd1, 1'b1},
      '{"vfcvt.f.xu.v", FP6_VFUNARY0, 2'b01, FP_UNARY, 5'd2, 1'b1},
      '{"vfcvt.f.x.v", FP6_VFUNARY0, 2'b01, FP_UNARY, 5'd3, 1'b1},
      '{"vfcvt.rtz.xu.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY, 5'd6, 1'b1},
      '{"vfcvt.rtz.x.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY, 5'd7, 1'b1},
      '{"vfwcvt.xu.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd8, 1'b1},
      '{"vfwcvt.x.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd9, 1'b1},
      '{"vfwcvt.f.xu.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd10, 1'b1},
      '{"vfwcvt.f.x.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd11, 1'b1},
      '{"vfwcvt.f.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd12, 1'b1},
      '{"vfwcvt.rtz.xu.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd14, 1'b1},
      '{"vfwcvt.rtz.x.f.v", FP6_VFUNARY0, 2'b01, FP_UNARY_WIDE, 5'd15, 1'b1},
      '{"vfncvt.xu.f.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd16, 1'b1},
      '{"vfncvt.x.f.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd17, 1'b1},
      '{"vfncvt.f.xu.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd18, 1'b1},
      '{"vfncvt.f.x.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd19, 1'b1},
      '{"vfncvt.f.f.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd20, 1'b1},
      '{"vfncvt.rod.f.f.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd21, 1'b1},
      '{"vfncvt.rtz.xu.f.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd22, 1'b1},
      '{"vfncvt.rtz.x.f.w", FP6_VFUNARY0, 2'b01, FP_UNARY_NARROW, 5'd23, 1'b1}
  };

  bit [63:0] fp_out_next;
  bit [63:0] fp_data_next;

  // ------------------------------------------------------------------
  // Instruction builders

  function automatic prog_item_t fp_vv(string name, bit [5:0] funct6, int vd, int vs2, int vs1,
                                       bit vm = 1'b1, bit [2:0] frm = 3'd0);
    prog_item_t item = op_vv(name, funct6, vd, vs2, vs1, vm, F3_FVV);
    item.frm = frm;
    return item;
  endfunction

  // f[rs1] goes whole into rs1; the block checks the NaN boxing
  function automatic prog_item_t fp_vf(string name, bit [5:0] funct6, int vd, int vs2,
                                       bit [63:0] scalar, bit vm = 1'b1, bit [2:0] frm = 3'd0);
    prog_item_t item = op_vx(name, funct6, vd, vs2, scalar, vm, F3_FVF);
    item.frm = frm;
    item.text = $sformatf("%s.vf v%0d, v%0d, f(=%h)%s", name, vd, vs2, scalar, mask_text(vm));
    return item;
  endfunction

  function automatic prog_item_t fp_unary(string name, bit [5:0] funct6, bit [4:0] selector,
                                          int vd, int vs2, bit vm = 1'b1, bit [2:0] frm = 3'd0);
    prog_item_t item = op_vv(name, funct6, vd, vs2, selector, vm, F3_FVV);
    item.frm = frm;
    item.text = $sformatf("%s v%0d, v%0d%s", name, vd, vs2, mask_text(vm));
    return item;
  endfunction

  function automatic fp_op_t fp_find(string name);
    foreach (fp_ops[k]) if (fp_ops[k].name == name) return fp_ops[k];
    env.fail($sformatf("no FP operation %s", name));
    return fp_ops[0];
  endfunction

  function automatic prog_item_t fp_named_vv(string name, int vd, int vs2, int vs1,
                                             bit vm = 1'b1, bit [2:0] frm = 3'd0);
    fp_op_t op = fp_find(name);
    if (op.shape inside {FP_UNARY, FP_UNARY_WIDE, FP_UNARY_NARROW})
      return fp_unary(op.name, op.funct6, op.selector, vd, vs2, vm, frm);
    return fp_vv(op.name, op.funct6, vd, vs2, vs1, vm, frm);
  endfunction

  function automatic prog_item_t fp_named_vf(string name, int vd, int vs2, bit [63:0] scalar,
                                             bit vm = 1'b1, bit [2:0] frm = 3'd0);
    fp_op_t op = fp_find(name);
    return fp_vf(op.name, op.funct6, vd, vs2, scalar, vm, frm);
  endfunction

  // ------------------------------------------------------------------
  // Operand values

  typedef enum int {
    FP_MIX,
    FP_TAME,
    FP_TINY,
    FP_SNAN
  } fp_mix_e;

  function automatic bit [63:0] fp_bits(bit sign, int biased, bit [63:0] fraction, int sew);
    return mvu_ref_fp_pkg::pack(sign, biased, fraction, sew);
  endfunction

  // Zeros, infinities, NaNs of both kinds, subnormals and extremes
  function automatic bit [63:0] fp_special(int sew);
    int m = mvu_ref_fp_pkg::mant_bits(sew);
    int top = (1 << mvu_ref_fp_pkg::exp_bits(sew)) - 1;
    bit sign = env.rng.chance(50);
    bit [63:0] fraction = env.rng.next64() & ~(~64'd0 << m);
    case (env.rng.range(0, 8))
      0: return fp_bits(sign, 0, 0, sew);
      1: return fp_bits(sign, top, 0, sew);
      2: return fp_bits(sign, top, fraction | (64'd1 << (m - 1)), sew);
      3: return fp_bits(sign, top, (fraction >> 1) | 64'd1, sew);
      4, 5: return fp_bits(sign, 0, (fraction >> env.rng.range(0, m - 1)) | 64'd1, sew);
      6: return fp_bits(sign, top - 1 - env.rng.range(0, 2), fraction, sew);
      7: return fp_bits(sign, 1 + env.rng.range(0, 1), fraction, sew);
      default: return fp_bits(sign, top - 1, ~64'd0, sew);
    endcase
  endfunction

  // Exponents within a few binades of 1.0, so sums cancel and products stay finite
  function automatic bit [63:0] fp_ordinary(int sew, int spread = 6);
    int bias = mvu_ref_fp_pkg::bias_of(sew);
    return fp_bits(env.rng.chance(50), bias + env.rng.range(-spread, spread), env.rng.next64(),
                   sew);
  endfunction

  // Subnormals and the smallest normals
  function automatic bit [63:0] fp_tiny(int sew);
    int m = mvu_ref_fp_pkg::mant_bits(sew);
    bit [63:0] fraction = (env.rng.next64() & ~(~64'd0 << m)) >> env.rng.range(0, m - 1);
    if (env.rng.chance(20)) return fp_bits(env.rng.chance(50), 1, env.rng.next64(), sew);
    return fp_bits(env.rng.chance(50), 0, fraction | 64'd1, sew);
  endfunction

  function automatic bit [63:0] fp_value(int sew, fp_mix_e mix);
    case (mix)
      FP_TAME: return fp_ordinary(sew);
      FP_TINY: return fp_tiny(sew);
      FP_SNAN:
      return fp_bits(env.rng.chance(50), (1 << mvu_ref_fp_pkg::exp_bits(sew)) - 1,
                     64'(env.rng.range(1, 255)), sew);
      default: begin
        int draw = env.rng.range(0, 99);
        if (draw < 35) return fp_special(sew);
        if (draw < 80) return fp_ordinary(sew, 20);
        return env.rng.next64() & (sew == 64 ? ~64'd0 : ~(~64'd0 << sew));
      end
    endcase
  endfunction

  // NaN-boxed scalar, now and then left unboxed so it reads as the canonical NaN
  function automatic bit [63:0] fp_scalar_of(int sew, fp_mix_e mix = FP_MIX);
    bit [63:0] value = fp_value(sew, mix);
    if (sew == 64) return value;
    if (mix == FP_MIX && env.rng.chance(4)) return value;
    return value | (~64'd0 << sew);
  endfunction

  function automatic bit [63:0] fp_alloc(int bytes);
    bit [63:0] base;
    if (fp_data_next + 64'(bytes) > FP_DATA + 64'(FP_DATA_BYTES)) fp_data_next = FP_DATA;
    base = fp_data_next;
    fp_data_next += 64'(bytes);
    return base;
  endfunction

  // Count 512-byte blocks of values at SEW into the groups from first_reg
  // on, eight registers apart; returns the address of the first block
  function automatic bit [63:0] fp_fill(int sew, fp_mix_e mix, int first_reg = 0, int count = 4);
    bit [63:0] start = fp_alloc(count * 512);
    for (int g = 0; g < count; g++) begin
      bit [63:0] base = start + 64'(g * 512);
      for (int e = 0; e < 512 * 8 / sew; e++) begin
        bit [63:0] value = fp_value(sew, mix);
        for (int b = 0; b < sew / 8; b++)
          env.poke(env.phys(base + 64'(e * sew / 8 + b)), value[8*b+:8]);
      end
      env.add(vl_whole(8, 64, first_reg + 8 * g, base));
    end
    return start;
  endfunction

  // Store a register group to the next free slot of the result area
  function automatic void fp_keep(int vs3, int nregs = 8);
    if (fp_out_next + 64'(nregs * VLENB) > FP_OUT + 64'(FP_OUT_BYTES)) fp_out_next = FP_OUT;
    env.add(vs_whole(nregs, vs3, fp_out_next));
    fp_out_next += 64'(nregs * VLENB);
  endfunction

  // Result and operand areas from their start
  function automatic void fp_areas_reset();
    fp_out_next = FP_OUT;
    fp_data_next = FP_DATA;
  endfunction

  // ------------------------------------------------------------------
  // Random FP instructions

  function automatic bit [2:0] fp_random_frm();
    if (env.rng.chance(3)) return 3'(env.rng.range(5, 7));
    return 3'(env.rng.range(0, 4));
  endfunction

  function automatic prog_item_t fp_random_op();
    fp_op_t op = fp_ops[env.rng.range(0, fp_ops.size() - 1)];
    bit vm = !env.rng.chance(30);
    bit [2:0] frm = fp_random_frm();
    bit vf;
    int vd;
    int vs2;
    int vs1 = pick_reg();

    case (op.shape)
      FP_WIDE, FP_UNARY_WIDE: begin
        vd = pick_reg(16);
        vs2 = pick_reg();
      end
      FP_WIDE_W: begin
        vd = pick_reg(16);
        vs2 = env.rng.chance(50) ? vd : pick_reg(16);
      end
      FP_UNARY_NARROW: begin
        vd = pick_reg();
        vs2 = pick_reg(16);
      end
      FP_MASK: begin
        vd = env.rng.range(1, 7);
        vs2 = pick_reg();
      end
      default: begin
        vd = pick_reg();
        vs2 = pick_reg();
      end
    endcase
    if (!vm && vd == 0) vm = 1'b1;

    do vf = env.rng.chance(40); while (!op.forms[vf]);
    if (vf)
      return fp_vf(op.name, op.funct6, vd, vs2, fp_scalar_of(gen_sew == 8 ? 16 : gen_sew), vm,
                   frm);
    if (op.shape inside {FP_UNARY, FP_UNARY_WIDE, FP_UNARY_NARROW})
      return fp_unary(op.name, op.funct6, op.selector, vd, vs2, vm, frm);
    return fp_vv(op.name, op.funct6, vd, vs2, vs1, vm, frm);
  endfunction

  // FP SEWs mostly, SEW 8 now and then for the integer conversions
  function automatic void fp_random_config();
    int sews[4] = '{16, 32, 64, 8};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    int sew;
    int code;
    do begin
      sew = env.rng.chance(90) ? sews[env.rng.range(0, 2)] : 8;
      code = codes[env.rng.range(0, 6)];
    end while (!legal_config(sew, code));
    set_config(env.rng.chance(70) ? vlmax(sew, code) : env.rng.range(0, vlmax(sew, code) + 3),
               sew, code, env.rng.chance(50), env.rng.chance(50));
  endfunction

  // ------------------------------------------------------------------
  // Tests

  // Widening FP16 multiply-adds on subnormal FP16 inputs and on FP32
  // addends set up so that the result lands in the FP32 subnormal range,
  // plus FP16 single-width multiply-adds with subnormal results, in every
  // rounding mode
  task automatic test_fp_wfma_subnormal();
    prologue();
    fp_areas_reset();
    for (bit [2:0] frm = 0; frm <= 4; frm++) begin
      bit [63:0] start;
      bit [63:0] addends = fp_alloc(256);

      // Tiny FP16 values everywhere
      set_config(vlmax(16, 1), 16, 1);
      start = fp_fill(16, FP_TINY, 0, 4);

      // FP32 addends in v8..v15 that cancel the exact product of
      // v16 and v20 down to an FP32 subnormal in half of the elements
      for (int e = 0; e < 64; e++) begin
        bit [63:0] a = 0;
        bit [63:0] b = 0;
        bit [63:0] addend;
        for (int k = 0; k < 2; k++) begin
          a[8*k+:8] = env.peek(env.phys(start + 64'(2 * 512 + 2 * e + k)));
          b[8*k+:8] = env.peek(env.phys(start + 64'(2 * 512 + 2 * 64 + 2 * e + k)));
        end
        if (env.rng.chance(50)) begin
          bit [63:0] product = mvu_ref_fp_pkg::fp_wmul(a, b, 16, 3'd0).value;
          bit [63:0] offset = fp_tiny(32);
          addend = mvu_ref_fp_pkg::fp_sub(offset, product, 32, 3'd0).value;
        end else begin
          addend = fp_tiny(32);
        end
        for (int k = 0; k < 4; k++)
          env.poke(env.phys(addends + 64'(4 * e + k)), addend[8*k+:8]);
      end
      set_config(64, 32, 2);
      env.add(vload(32, 8, addends));
      env.add(vload(32, 12, addends));

      // At LMUL 2, v16 holds elements 0..63 of the third block and v18 64..127
      set_config(64, 16, 1);
      env.add(fp_named_vv("vfwmacc", 8, 16, 18, 1'b1, frm));
      env.add(fp_named_vv("vfwnmsac", 12, 18, 16, 1'b1, frm));
      fp_keep(8);
      env.add(fp_named_vf("vfwmsac", 8, 16, fp_scalar_of(16, FP_TINY), 1'b0, frm));
      env.add(fp_named_vf("vfwnmacc", 12, 18, fp_scalar_of(16, FP_TINY), 1'b1, frm));
      env.add(fp_named_vv("vfwmul", 20, 16, 18, 1'b0, frm));
      fp_keep(8);
      env.add(fp_named_vv("vfwadd", 8, 16, 18, 1'b1, frm));
      env.add(fp_named_vv("vfwsub.w", 12, 12, 16, 1'b1, frm));
      env.add(fp_named_vf("vfwadd.w", 20, 20, fp_scalar_of(16, FP_TINY), 1'b0, frm));
      fp_keep(8);
      fp_keep(16);

      // FP16 single width: products of tiny values round into the subnormal range
      set_config(vlmax(16, 1), 16, 1);
      env.add(fp_named_vv("vfmul", 2, 16, 18, 1'b1, frm));
      env.add(fp_named_vv("vfmacc", 24, 16, 26, 1'b1, frm));
      env.add(fp_named_vv("vfnmsub", 28, 18, 30, 1'b0, frm));
      env.add(fp_named_vf("vfmadd", 26, 16, fp_scalar_of(16, FP_TAME), 1'b1, frm));
      env.add(fp_named_vf("vfmul", 4, 24, fp_scalar_of(16, FP_TAME), 1'b1, frm));
      fp_keep(0);
      fp_keep(24);
    end
    finish();
  endtask

  // vl 0 and vstart at or above vl, mask-undisturbed. The registers hold
  // signaling NaNs, so an element that is computed raises NV.
  task automatic test_fp_vl0();
    string names[12] = '{"vfadd", "vfmacc", "vfwmacc", "vfnmsub", "vfdiv", "vfsqrt.v",
                         "vmfeq", "vfmin", "vfncvt.f.f.w", "vfwcvt.f.f.v", "vfrec7.v",
                         "vfclass.v"};
    int sews[3] = '{16, 32, 64};
    prologue();
    fp_areas_reset();
    foreach (sews[s]) begin
      bit [63:0] snan = mvu_ref_fp_pkg::pack(1'b0, (1 << mvu_ref_fp_pkg::exp_bits(sews[s])) - 1,
                                             64'd1, sews[s]) | (~64'd0 << sews[s]);
      void'(fp_fill(sews[s], FP_SNAN));
      for (int pass = 0; pass < 3; pass++) begin
        set_config(pass == 0 ? 0 : 4, sews[s], 0, 1'b0, 1'b0);
        foreach (names[k]) begin
          bit vm = k % 2 == 0;
          int vd = names[k] == "vmfeq" ? 1 : 8;
          int vs2 = names[k] == "vfncvt.f.f.w" ? 16 : 24;
          if (sews[s] == 64 &&
              (names[k] == "vfwmacc" || names[k] == "vfncvt.f.f.w" || names[k] == "vfwcvt.f.f.v"))
            continue;
          if (pass == 1) env.add(csrwi(CSR_VSTART, 5'd4));
          if (pass == 2) env.add(csrwi(CSR_VSTART, 5'd9));
          if (k % 3 == 2 && fp_find(names[k]).forms[1])
            env.add(fp_named_vf(names[k], vd, vs2, snan, vm, 3'(k % 5)));
          else env.add(fp_named_vv(names[k], vd, vs2, 26, vm, 3'(k % 5)));
          env.add(csrr(CSR_VSTART));
        end
      end
    end
    finish();
  endtask

  // A divide still running when a consumer, a kill and the trap of an
  // older memory instruction arrive
  task automatic test_fp_div_hazard();
    bit [63:0] crossing = VA_HOLE + 64'h1000 - 64'd32;
    prologue();
    fp_areas_reset();
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    void'(fp_fill(64, FP_TAME));
    set_config(vlmax(64, 2), 64, 2);

    // Consumers in both units, a WAR on the divisor and a WAW on the quotient
    env.add(fp_named_vv("vfdiv", 8, 16, 20));
    env.add(fp_named_vv("vfadd", 12, 8, 4));
    env.add(op_vv("vadd", F6_VADD, 28, 8, 4));
    env.add(fp_named_vv("vfmul", 20, 24, 24));
    env.add(fp_named_vv("vfsqrt.v", 8, 24, 0));
    env.add(fp_named_vv("vfmacc", 12, 8, 8));
    run_program();

    // Divides back to back with their consumers
    for (int k = 0; k < 4; k++) begin
      env.add(fp_named_vv("vfdiv", 8 + 4 * (k % 2), 16, 20, k % 2 == 0));
      env.add(fp_named_vf("vfrdiv", 24, 8 + 4 * (k % 2), fp_scalar_of(64, FP_TAME)));
    end
    env.add(fp_named_vv("vfsqrt.v", 4, 24, 0));
    env.add(fp_named_vv("vfadd", 28, 4, 24));
    run_program();

    // Kills at several points of a running divide
    env.check_after_kill = 1'b1;
    for (int delay = 0; delay < 80; delay += 7) begin
      env.kill_after_index = env.prog.size();
      env.kill_after_delay = delay;
      env.add(fp_named_vv("vfdiv", 8, 16, 20));
      env.add(fp_named_vv("vfadd", 12, 8, 4));
      env.add(fp_named_vv("vfsqrt.v", 24, 8, 0));
      run_program();
      env.kill_after_index = -1;
    end
    env.check_after_kill = 1'b0;

    // The load after the divide writes four elements of the divisor, then
    // faults; the divide is older and must finish with the old divisor
    env.add(fp_named_vv("vfdiv", 8, 16, 20));
    env.add(vload(64, 20, crossing));
    env.add(fp_named_vv("vfadd", 12, 8, 20));
    run_program();

    // The divide behind the faulting load never starts
    env.add(fp_named_vv("vfsqrt.v", 4, 16, 0));
    env.add(vload(64, 24, crossing));
    env.add(fp_named_vv("vfdiv", 8, 24, 4));
    env.add(fp_named_vv("vfadd", 12, 8, 4));
    run_program();

    // A divide at FP16 and LMUL 8 runs longest
    set_config(vlmax(16, 3), 16, 3);
    env.add(fp_named_vv("vfdiv", 8, 16, 24));
    env.add(vload(16, 24, crossing));
    env.add(fp_named_vv("vfadd", 16, 8, 24));
    run_program();
    finish();
  endtask

  // Random FP instructions mixed with integer, memory and configuration work
  task automatic test_fp_random();
    prologue();
    fp_areas_reset();
    random_map(1'b0);
    make_hot_bases(1'b0);
    void'(fp_fill(64, FP_MIX));
    fp_random_config();
    for (int k = 0; k < 700; k++) begin
      int kind = env.rng.range(0, 99);
      if (kind < 6) fp_random_config();
      else if (kind < 8) void'(fp_fill(gen_sew == 8 ? 16 : gen_sew, FP_MIX));
      else if (kind < 70) env.add(fp_random_op());
      else if (kind < 82) env.add(random_alu());
      else if (kind < 94) env.add(random_mem());
      else fp_keep(8 * env.rng.range(0, 3));
    end
    finish();
  endtask

  // Register-blocked vfmacc.vf kernel with every operand in registers.
  // Six accumulator groups at LMUL 4 take turns, so a group is read again
  // 48 cycles after it was written. Two runs of different length cancel
  // the fixed start and drain time, and the rate is counted in element
  // groups (256 bits) per cycle against one per cycle.
  //
  // The plain kernel takes vs2 from v0 and v4 with accumulators v8 to v28,
  // so it meets the bank conflicts v0/v12 and v4/v8 at LMUL 4. With
  // conflict_free set vs2 comes from v0 and v12 and the accumulators are
  // v4, v8 and v16 to v28, and no vd/vs2 pair is in the conflict table.
  task automatic test_fp_rate(int sew, bit conflict_free = 1'b0);
    int     counts[2] = '{48, 240};
    longint span[2] = '{0, 0};
    int     code = 2;
    int     groups = vlmax(sew, code) * sew / 256;
    int     accumulators[6] = '{8, 12, 16, 20, 24, 28};
    int     sources[2] = '{0, 4};
    string  kernel = "";
    string  kernel_text = "";
    real    rate;
    int     traps;
    bit [63:0] scalars[4];
    if (conflict_free) begin
      accumulators = '{4, 8, 16, 20, 24, 28};
      sources = '{0, 12};
      kernel = "_free";
      kernel_text = " without bank conflicts";
    end
    prologue();
    fp_areas_reset();
    quiet_world();
    void'(fp_fill(sew, FP_TAME));
    set_config(vlmax(sew, code), sew, code);
    foreach (scalars[k]) scalars[k] = fp_scalar_of(sew, FP_TAME);
    run_program();
    traps = env.traps;

    foreach (counts[c]) begin
      int first = env.prog.size();
      int last;
      env.add(csrr(CSR_VL));
      for (int k = 0; k < counts[c]; k++)
        env.add(fp_named_vf("vfmacc", accumulators[k % 6], sources[(k / 6) % 2], scalars[k % 4]));
      for (int a = 0; a < 6; a++) env.add(vstore(sew, accumulators[a], FP_OUT + 64'(a * 256)));
      last = env.prog.size() - 1;
      run_program();
      if (env.resp_cycle.exists(first) && env.resp_cycle.exists(last))
        span[c] = env.resp_cycle[last] - env.resp_cycle[first];
    end

    rate = span[1] > span[0] ?
        100.0 * real'((counts[1] - counts[0]) * groups) / real'(span[1] - span[0]) : 0.0;
    $display("METRIC fma_rate%s_fp%0d_pct %0.1f target 90", kernel, sew, rate);
    finish();
    if (span[0] <= 0 || span[1] <= 0) env.fail("FMA kernel not measured");
    if (env.traps != traps)
      env.fail($sformatf("%0d instructions of the FMA kernel trapped", env.traps - traps));
    if (rate < 90.0)
      env.fail($sformatf("FP%0d vfmacc.vf kernel%s at %0.1f percent of peak FMA rate, target 90",
                         sew, kernel_text, rate));
  endtask

  // Bank of a register by the hash of the architecture document, worked out
  // here apart from the design's own package
  function automatic int fp_bank(int register);
    bit [4:0] r = 5'(register);
    return 2 * int'(r[4] ^ r[1]) + int'(r[3] ^ r[2] ^ r[0]);
  endfunction

  function automatic bit fp_banks_meet(int first, int second, int registers);
    for (int k = 0; k < registers; k++)
      if (fp_bank(first + k) == fp_bank(second + k)) return 1'b1;
    return 1'b0;
  endfunction

  // One vs2/accumulator pairing of the FMA kernel. vs2 goes into the
  // accumulator of the pairing on every fourth instruction and into three
  // filler accumulators, which share no bank with vs2, in between. So every
  // accumulator is read again at least 16 groups after its last read, which
  // covers the FMA latency at LMUL 2. With the pairing on every other
  // instruction the LMUL 2 controls reached only 66.7 percent. The figure is
  // the group rate between the completions of instructions 4 and 12, so
  // start and drain stay out of it.
  task automatic fp_pair_rate(int sew, int code, int source, int accumulator, output real rate);
    int registers = lmul_eighths(code) / 8;
    int groups = vlmax(sew, code) * sew / 256;
    int fillers[$];
    int first;
    bit [63:0] scalars[4];
    for (int k = 1; k < 32 / registers && fillers.size() < 3; k++) begin
      int candidate = (accumulator + k * registers) % 32;
      if (candidate != source && !fp_banks_meet(source, candidate, registers))
        fillers.push_back(candidate);
    end
    if (fillers.size() < 3)
      env.fail($sformatf("no three filler accumulators free of v%0d at LMUL %0d", source, registers));
    foreach (scalars[k]) scalars[k] = fp_scalar_of(sew, FP_TAME);

    first = env.prog.size();
    for (int k = 0; k <= 12; k++)
      env.add(fp_named_vf("vfmacc", k % 4 == 0 ? accumulator : fillers[k % 4 - 1], source,
                          scalars[k % 4]));
    run_program();
    rate = 0.0;
    if (env.resp_cycle.exists(first + 4) && env.resp_cycle.exists(first + 12) &&
        env.resp_cycle[first + 12] > env.resp_cycle[first + 4])
      rate = 100.0 * real'(8 * groups) /
             real'(env.resp_cycle[first + 12] - env.resp_cycle[first + 4]);
  endtask

  // The FMA kernel on every pair of aligned register groups at this LMUL,
  // each way round. The conflict table of the architecture document names
  // the pairs that share a bank, and every other pair must be free.
  task automatic test_fp_pairs(int sew, int code);
    int conflicting_m4[8] = '{0, 12, 4, 8, 16, 28, 20, 24};
    int conflicting_m2[48] = '{0, 12, 0, 18, 0, 30, 2, 14, 2, 16, 2, 28, 4, 8, 4, 22, 4, 26,
                               6, 10, 6, 20, 6, 24, 8, 22, 8, 26, 10, 20, 10, 24, 12, 18,
                               12, 30, 14, 16, 14, 28, 16, 28, 18, 30, 20, 24, 22, 26};
    int registers = lmul_eighths(code) / 8;
    bit listed[int];
    int pairs[$];
    int traps;
    int misses = 0;
    int conflicting;
    real lowest[2] = '{100.0, 100.0};
    string missed = "";

    if (code == 2) foreach (conflicting_m4[k]) pairs.push_back(conflicting_m4[k]);
    else foreach (conflicting_m2[k]) pairs.push_back(conflicting_m2[k]);
    for (int p = 0; p < pairs.size(); p += 2) listed[32 * pairs[p] + pairs[p+1]] = 1'b1;
    conflicting = pairs.size() / 2;
    pairs.delete();
    for (int first = 0; first < 32; first += registers)
      for (int second = first + registers; second < 32; second += registers) begin
        pairs.push_back(first);
        pairs.push_back(second);
      end

    // The table and the hash must agree before the figures mean anything
    for (int p = 0; p < pairs.size(); p += 2)
      if (fp_banks_meet(pairs[p], pairs[p+1], registers) != listed.exists(32 * pairs[p] + pairs[p+1]))
        env.fail($sformatf("v%0d/v%0d at LMUL %0d: conflict table and bank hash disagree",
                           pairs[p], pairs[p+1], registers));

    prologue();
    fp_areas_reset();
    quiet_world();
    void'(fp_fill(sew, FP_TAME));
    set_config(vlmax(sew, code), sew, code);
    run_program();
    traps = env.traps;

    for (int p = 0; p < pairs.size(); p += 2) begin
      for (int way = 0; way < 2; way++) begin
        int source = way == 0 ? pairs[p] : pairs[p+1];
        int accumulator = way == 0 ? pairs[p+1] : pairs[p];
        real rate;
        bit in_table = listed.exists(32 * pairs[p] + pairs[p+1]);
        string role = in_table ? "conflicting" : "free";
        fp_pair_rate(sew, code, source, accumulator, rate);
        $display("METRIC fma_pair_rate_fp%0d_m%0d_vs2_v%0d_vd_v%0d_pct %0.1f target 90 %s", sew,
                 registers, source, accumulator, rate, role);
        if (rate < lowest[in_table]) lowest[in_table] = rate;
        if (rate < 90.0) begin
          misses++;
          missed = {missed, $sformatf(" v%0d/v%0d %0.1f", source, accumulator, rate)};
        end
      end

      // Registers against the model every 16 pairings; the accumulators
      // carry a wrong sum forward until then
      if (p % 16 == 14 || p + 2 == pairs.size()) begin
        for (int r = 0; r < 32; r += 8) env.add(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
        env.add(ctl_item(IT_CHECK));
        run_program();
      end
    end

    $display("METRIC fma_pair_rate_fp%0d_m%0d_lowest_free_pct %0.1f over %0d pairings", sew,
             registers, lowest[0], pairs.size() - 2 * conflicting);
    $display("METRIC fma_pair_rate_fp%0d_m%0d_lowest_conflicting_pct %0.1f over %0d pairings", sew,
             registers, lowest[1], 2 * conflicting);
    finish();
    if (env.traps != traps)
      env.fail($sformatf("%0d instructions of the FMA kernel trapped", env.traps - traps));
    if (misses > 0)
      env.fail($sformatf("FP%0d vfmacc.vf kernel at LMUL %0d under 90 percent of peak FMA rate on %0d of %0d pairings (vs2/vd percent):%s",
                         sew, registers, misses, pairs.size(), missed));
  endtask

  // One instruction of every unit at every legal SEW and LMUL. At SEW 8 the
  // FP divide unit runs only the conversion from 8-bit integers to FP16.
  task automatic test_cover_configs();
    int sews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    prologue();
    fp_areas_reset();
    void'(fp_fill(64, FP_TAME));

    foreach (sews[s]) begin
      foreach (codes[c]) begin
        int sew = sews[s];
        int code = codes[c];
        if (!legal_config(sew, code)) continue;
        set_config(vlmax(sew, code), sew, code);
        env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
        env.add(op_vv("vmul", F6_VMUL, 8, 16, 24, 1'b1, F3_MVV));
        env.add(op_vi("vslideup", 6'b001110, 8, 16, 5'd3));
        env.add(vload(sew, 16, FP_DATA));
        env.add(vstore(sew, 8, FP_OUT));
        if (sew > 8) begin
          env.add(fp_named_vv("vfadd", 24, 16, 8));
          env.add(fp_named_vv("vfdiv", 8, 16, 24));
        end else if (code != 3) begin
          env.add(fp_named_vv("vfwcvt.f.x.v", 16, 8, 0));
        end
      end
    end
    finish();
    if (env.traps != 0) env.fail($sformatf("%0d instructions trapped", env.traps));
  endtask

  task automatic run_fp_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "fp_wfma_subnormal": test_fp_wfma_subnormal();
      "fp_vl0": test_fp_vl0();
      "fp_div_hazard": test_fp_div_hazard();
      "fp_random": test_fp_random();
      "fp_rate64": test_fp_rate(64);
      "fp_rate32": test_fp_rate(32);
      "fp_rate64_free": test_fp_rate(64, 1'b1);
      "fp_rate32_free": test_fp_rate(32, 1'b1);
      "fp_pairs64_m4": test_fp_pairs(64, 2);
      "fp_pairs32_m4": test_fp_pairs(32, 2);
      "fp_pairs64_m2": test_fp_pairs(64, 1);
      "fp_pairs32_m2": test_fp_pairs(32, 1);
      "cover_configs": test_cover_configs();
      default: found = 1'b0;
    endcase
  endtask
