// Permutation tests of tb_top, reached from run_test for names it does not know

  typedef enum int {
    PS_RED,
    PS_WRED,
    PS_FRED,
    PS_FWRED,
    PS_SLIDE_UP,
    PS_SLIDE_DOWN,
    PS_GATHER,
    PS_GATHER16,
    PS_COMPRESS,
    PS_MASK_LOGIC,
    PS_MASK_SCALAR,
    PS_MASK_SET,
    PS_IOTA,
    PS_VID,
    PS_MV_X_S,
    PS_MV_S_X,
    PS_FMV_F_S,
    PS_FMV_S_F
  } perm_shape_e;

  typedef struct {
    string       name;
    bit [5:0]    funct6;
    bit [2:0]    funct3;
    perm_shape_e shape;
    bit [4:0]    selector;  // vs1 field of the unary forms
  } perm_op_t;

  perm_op_t perm_ops[$] = '{
      '{"vredsum.vs", 6'b000000, F3_MVV, PS_RED, 5'd0},
      '{"vredand.vs", 6'b000001, F3_MVV, PS_RED, 5'd0},
      '{"vredor.vs", 6'b000010, F3_MVV, PS_RED, 5'd0},
      '{"vredxor.vs", 6'b000011, F3_MVV, PS_RED, 5'd0},
      '{"vredminu.vs", 6'b000100, F3_MVV, PS_RED, 5'd0},
      '{"vredmin.vs", 6'b000101, F3_MVV, PS_RED, 5'd0},
      '{"vredmaxu.vs", 6'b000110, F3_MVV, PS_RED, 5'd0},
      '{"vredmax.vs", 6'b000111, F3_MVV, PS_RED, 5'd0},
      '{"vwredsumu.vs", 6'b110000, F3_IVV, PS_WRED, 5'd0},
      '{"vwredsum.vs", 6'b110001, F3_IVV, PS_WRED, 5'd0},
      '{"vfredusum.vs", 6'b000001, F3_FVV, PS_FRED, 5'd0},
      '{"vfredosum.vs", 6'b000011, F3_FVV, PS_FRED, 5'd0},
      '{"vfredmin.vs", 6'b000101, F3_FVV, PS_FRED, 5'd0},
      '{"vfredmax.vs", 6'b000111, F3_FVV, PS_FRED, 5'd0},
      '{"vfwredusum.vs", 6'b110001, F3_FVV, PS_FWRED, 5'd0},
      '{"vfwredosum.vs", 6'b110011, F3_FVV, PS_FWRED, 5'd0},
      '{"vslideup.vx", 6'b001110, F3_IVX, PS_SLIDE_UP, 5'd0},
      '{"vslideup.vi", 6'b001110, F3_IVI, PS_SLIDE_UP, 5'd0},
      '{"vslidedown.vx", 6'b001111, F3_IVX, PS_SLIDE_DOWN, 5'd0},
      '{"vslidedown.vi", 6'b001111, F3_IVI, PS_SLIDE_DOWN, 5'd0},
      '{"vslide1up.vx", 6'b001110, F3_MVX, PS_SLIDE_UP, 5'd0},
      '{"vslide1down.vx", 6'b001111, F3_MVX, PS_SLIDE_DOWN, 5'd0},
      '{"vfslide1up.vf", 6'b001110, F3_FVF, PS_SLIDE_UP, 5'd0},
      '{"vfslide1down.vf", 6'b001111, F3_FVF, PS_SLIDE_DOWN, 5'd0},
      '{"vrgather.vv", 6'b001100, F3_IVV, PS_GATHER, 5'd0},
      '{"vrgather.vx", 6'b001100, F3_IVX, PS_GATHER, 5'd0},
      '{"vrgather.vi", 6'b001100, F3_IVI, PS_GATHER, 5'd0},
      '{"vrgatherei16.vv", 6'b001110, F3_IVV, PS_GATHER16, 5'd0},
      '{"vcompress.vm", 6'b010111, F3_MVV, PS_COMPRESS, 5'd0},
      '{"vmand.mm", 6'b011001, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmnand.mm", 6'b011101, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmandn.mm", 6'b011000, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmxor.mm", 6'b011011, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmor.mm", 6'b011010, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmnor.mm", 6'b011110, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmorn.mm", 6'b011100, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vmxnor.mm", 6'b011111, F3_MVV, PS_MASK_LOGIC, 5'd0},
      '{"vcpop.m", 6'b010000, F3_MVV, PS_MASK_SCALAR, 5'd16},
      '{"vfirst.m", 6'b010000, F3_MVV, PS_MASK_SCALAR, 5'd17},
      '{"vmsbf.m", 6'b010100, F3_MVV, PS_MASK_SET, 5'd1},
      '{"vmsof.m", 6'b010100, F3_MVV, PS_MASK_SET, 5'd2},
      '{"vmsif.m", 6'b010100, F3_MVV, PS_MASK_SET, 5'd3},
      '{"viota.m", 6'b010100, F3_MVV, PS_IOTA, 5'd16},
      '{"vid.v", 6'b010100, F3_MVV, PS_VID, 5'd17},
      '{"vmv.x.s", 6'b010000, F3_MVV, PS_MV_X_S, 5'd0},
      '{"vmv.s.x", 6'b010000, F3_MVX, PS_MV_S_X, 5'd0},
      '{"vfmv.f.s", 6'b010000, F3_FVV, PS_FMV_F_S, 5'd0},
      '{"vfmv.s.f", 6'b010000, F3_FVF, PS_FMV_S_F, 5'd0}
  };

  // ------------------------------------------------------------------
  // Instruction builders

  function automatic perm_op_t perm_find(string name);
    /*verilator no_inline_task*/
    foreach (perm_ops[k]) if (perm_ops[k].name == name) return perm_ops[k];
    env.fail($sformatf("no permutation operation %s", name));
    return perm_ops[0];
  endfunction

  function automatic bit perm_is_fp(perm_op_t op);
    /*verilator no_inline_task*/
    return op.funct3 inside {F3_FVV, F3_FVF};
  endfunction

  // The scalar goes to rs1 for the .vx and .vf forms and into the immediate
  // field for the .vi forms
  function automatic prog_item_t perm_item(perm_op_t op, int vd, int vs2, int vs1,
                                           bit [63:0] scalar = '0, bit vm = 1'b1,
                                           bit [2:0] frm = 3'd0);
    /*verilator no_inline_task*/
    bit [4:0] field1;
    bit [63:0] rs1 = '0;
    string operands;
    prog_item_t item;

    if (op.shape inside {PS_MV_S_X, PS_FMV_S_F, PS_VID}) vs2 = 0;
    case (op.funct3)
      F3_IVX, F3_MVX, F3_FVF: begin
        field1 = X_A0;
        rs1 = scalar;
      end
      F3_IVI: field1 = scalar[4:0];
      default: field1 = op.shape inside {PS_MASK_SCALAR, PS_MASK_SET, PS_IOTA, PS_VID,
                                          PS_MV_X_S, PS_FMV_F_S} ? op.selector : 5'(vs1);
    endcase

    case (op.shape)
      PS_MASK_SCALAR, PS_MV_X_S, PS_FMV_F_S: operands = $sformatf("x%0d, v%0d", vd, vs2);
      PS_MASK_SET, PS_IOTA: operands = $sformatf("v%0d, v%0d", vd, vs2);
      PS_VID: operands = $sformatf("v%0d", vd);
      PS_MV_S_X, PS_FMV_S_F: operands = $sformatf("v%0d, %h", vd, scalar);
      default: begin
        case (op.funct3)
          F3_IVX, F3_MVX, F3_FVF: operands = $sformatf("v%0d, v%0d, %h", vd, vs2, scalar);
          F3_IVI: operands = $sformatf("v%0d, v%0d, %0d", vd, vs2, scalar[4:0]);
          default: operands = $sformatf("v%0d, v%0d, v%0d", vd, vs2, vs1);
        endcase
      end
    endcase

    item = vec_item(opv(op.funct6, vm, vs2, field1, op.funct3, vd), rs1, '0,
                    $sformatf("%s %s%s", op.name, operands, mask_text(vm)));
    item.frm = frm;
    if (perm_is_fp(op)) item.text = $sformatf("%s (frm %0d)", item.text, frm);
    return item;
  endfunction

  function automatic prog_item_t perm_named(string name, int vd, int vs2, int vs1,
                                            bit [63:0] scalar = '0, bit vm = 1'b1,
                                            bit [2:0] frm = 3'd0);
    /*verilator no_inline_task*/
    return perm_item(perm_find(name), vd, vs2, vs1, scalar, vm, frm);
  endfunction

  // ------------------------------------------------------------------
  // Set-up and values

  // Register dump and full compare. +perm_check_each puts one behind every
  // permutation instruction, which names the first one that goes wrong.
  function automatic void perm_check();
    /*verilator no_inline_task*/
    for (int r = 0; r < 32; r += 8) env.add(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
    env.add(ctl_item(IT_CHECK));
  endfunction

  function automatic void perm_add(prog_item_t item);
    /*verilator no_inline_task*/
    env.add(item);
    if ($test$plusargs("perm_check_each")) perm_check();
  endfunction

  // One register from a list of SEW-wide values, the rest of it random
  function automatic void perm_load(int vector_reg, int sew, bit [63:0] values[$]);
    /*verilator no_inline_task*/
    bit [63:0] base = fp_alloc(VLENB);
    for (int e = 0; e < VLENB * 8 / sew; e++) begin
      bit [63:0] value = e < values.size() ? values[e] : env.rng.next64();
      for (int b = 0; b < sew / 8; b++)
        env.poke(env.phys(base + 64'(e * sew / 8 + b)), value[8*b+:8]);
    end
    env.add(vl_whole(1, 64, vector_reg, base));
  endfunction

  // A mask register with the given bits set and every other bit clear
  function automatic void perm_mask_load(int vector_reg, int bits[$]);
    /*verilator no_inline_task*/
    bit [63:0] words[$];
    for (int w = 0; w < VLEN / 64; w++) words.push_back(64'd0);
    foreach (bits[k]) words[bits[k] / 64][bits[k] % 64] = 1'b1;
    perm_load(vector_reg, 64, words);
  endfunction

  function automatic bit [63:0] fp_qnan(int sew, bit sign = 1'b0);
    /*verilator no_inline_task*/
    int m = mvu_ref_fp_pkg::mant_bits(sew);
    bit [63:0] payload = (env.rng.next64() & ~(~64'd0 << (m - 1))) | (64'd1 << (m - 1));
    return fp_bits(sign, (1 << mvu_ref_fp_pkg::exp_bits(sew)) - 1, payload, sew);
  endfunction

  function automatic bit [63:0] fp_snan(int sew, bit sign = 1'b0);
    /*verilator no_inline_task*/
    int m = mvu_ref_fp_pkg::mant_bits(sew);
    bit [63:0] payload = (env.rng.next64() & ~(~64'd0 << (m - 1))) | 64'd1;
    return fp_bits(sign, (1 << mvu_ref_fp_pkg::exp_bits(sew)) - 1, payload, sew);
  endfunction

  function automatic bit [63:0] perm_boxed(bit [63:0] value, int sew);
    /*verilator no_inline_task*/
    return sew == 64 ? value : (value | (~64'd0 << sew));
  endfunction

  // A configuration for the current test loop, or 0 when SEW and LMUL do not fit
  function automatic bit perm_config(int sew, int code, int avl, bit ta = 1'b0, bit ma = 1'b0);
    /*verilator no_inline_task*/
    if (!legal_config(sew, code)) return 1'b0;
    set_config(avl, sew, code, ta, ma);
    return 1'b1;
  endfunction

  // vl choices: VLMAX, one, an odd value below it and one past it
  function automatic int perm_avl(int sew, int code, int which);
    /*verilator no_inline_task*/
    int limit = vlmax(sew, code);
    case (which)
      0: return limit;
      1: return 1;
      2: return limit > 2 ? env.rng.range(2, limit - 1) | 1 : limit;
      default: return limit + env.rng.range(1, 9);
    endcase
  endfunction

  // Group size in registers at the current LMUL, at least 1
  function automatic int perm_group();
    /*verilator no_inline_task*/
    int size = lmul_eighths(gen_lmul) / 8;
    return size < 1 ? 1 : size;
  endfunction

  // ------------------------------------------------------------------
  // Random permutation instructions

  function automatic bit [63:0] perm_offset();
    /*verilator no_inline_task*/
    int limit = vlmax(gen_sew, gen_lmul);
    case (env.rng.range(0, 7))
      0: return 64'd0;
      1: return 64'd1;
      2: return 64'(limit - 1);
      3: return 64'(limit);
      4: return 64'(limit + env.rng.range(1, 40));
      5: return {1'b1, 63'(env.rng.range(0, 3))};
      default: return 64'(env.rng.range(0, limit));
    endcase
  endfunction

  function automatic prog_item_t random_perm_op();
    /*verilator no_inline_task*/
    perm_op_t op;
    int group = perm_group();
    bit vm = !env.rng.chance(35);
    bit [2:0] frm = fp_random_frm();
    int vd = pick_reg();
    int vs2 = pick_reg();
    int vs1 = pick_reg();
    bit [63:0] scalar = perm_offset();

    // FP forms need an FP SEW, widening ones SEW of 32 or less
    do op = perm_ops[env.rng.range(0, perm_ops.size() - 1)];
    while ((perm_is_fp(op) && gen_sew == 8) || (op.shape == PS_WRED && gen_sew == 64) ||
           (op.shape == PS_FWRED && gen_sew != 16 && gen_sew != 32) ||
           (op.shape == PS_GATHER16 && (lmul_eighths(gen_lmul) * 16 / gen_sew > 64 ||
                                        lmul_eighths(gen_lmul) * 16 / gen_sew < 1)));

    case (op.shape)
      PS_RED, PS_WRED, PS_FRED, PS_FWRED: begin
        vd = env.rng.chance(20) ? vs2 : env.rng.range(0, 31);
        vs1 = env.rng.chance(20) ? vd : env.rng.range(0, 31);
      end
      PS_SLIDE_UP, PS_SLIDE_DOWN, PS_GATHER: begin
        while (vd == vs2) vd = pick_reg();
        while (op.funct3 == F3_IVV && (vs1 == vd)) vs1 = pick_reg();
        if (op.funct3 == F3_IVV) begin
          // Indices mostly inside VLMAX
          scalar = '0;
        end
      end
      PS_GATHER16: begin
        int index_group = lmul_eighths(gen_lmul) * 16 / gen_sew / 8;
        if (index_group < 1) index_group = 1;
        vs1 = (env.rng.range(0, 31) / index_group) * index_group;
        while (vd == vs2 || overlapped(vd, real'(group), vs1, real'(index_group))) begin
          vd = pick_reg();
          vs2 = pick_reg();
        end
      end
      PS_COMPRESS: begin
        vm = 1'b1;
        while (vd == vs2) vd = pick_reg();
        vs1 = env.rng.range(0, 31);
        while (overlapped(vd, real'(group), vs1, 1.0)) vs1 = env.rng.range(0, 31);
      end
      PS_MASK_LOGIC: begin
        vm = 1'b1;
        vd = env.rng.range(0, 31);
        vs2 = env.rng.range(0, 31);
        vs1 = env.rng.range(0, 31);
      end
      PS_MASK_SCALAR, PS_MV_X_S, PS_FMV_F_S: begin
        vd = 5;
        vs2 = env.rng.range(0, 31);
        if (op.shape != PS_MASK_SCALAR) vm = 1'b1;
      end
      PS_MASK_SET: begin
        vd = env.rng.range(1, 31);
        vs2 = env.rng.range(0, 31);
        while (vs2 == vd) vs2 = env.rng.range(0, 31);
      end
      PS_IOTA: begin
        vs2 = env.rng.range(0, 31);
        while (overlapped(vd, real'(group), vs2, 1.0)) vs2 = env.rng.range(0, 31);
      end
      PS_MV_S_X, PS_FMV_S_F: begin
        vm = 1'b1;
        vd = env.rng.range(0, 31);
      end
      default: ;
    endcase
    if (!vm && vd == 0 && !(op.shape inside {PS_RED, PS_WRED, PS_FRED, PS_FWRED,
                                             PS_MASK_SCALAR}))
      vm = 1'b1;
    if (op.funct3 == F3_FVF) scalar = fp_scalar_of(gen_sew);
    else if (op.shape == PS_MV_S_X || op.funct3 == F3_MVX) scalar = random_scalar();
    return perm_item(op, vd, vs2, vs1, scalar, vm, frm);
  endfunction

  // Index registers: every element reduced below twice VLMAX, so about half
  // the indices select an element
  function automatic void perm_tame_indices(int vector_reg);
    /*verilator no_inline_task*/
    int limit = vlmax(gen_sew, gen_lmul);
    int bits = $clog2(2 * limit);
    if (gen_sew < 64 && bits >= gen_sew) return;
    env.add(op_vx("vand", F6_VAND, vector_reg, vector_reg, (64'd1 << bits) - 1));
  endfunction

  // ------------------------------------------------------------------
  // Smoke tests, one per engine

  task automatic test_perm_red_smoke();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    set_config(16, 32, 0);
    perm_add(perm_named("vredsum.vs", 1, 8, 9));
    perm_add(perm_named("vredmaxu.vs", 2, 8, 9, '0, 1'b0));
    perm_add(perm_named("vwredsum.vs", 3, 8, 9));
    set_config(vlmax(64, 3), 64, 3);
    perm_add(perm_named("vredsum.vs", 1, 8, 2));
    perm_add(perm_named("vredxor.vs", 3, 16, 4, '0, 1'b0));
    void'(fp_fill(32, FP_TAME));
    set_config(vlmax(32, 1), 32, 1);
    perm_add(perm_named("vfredosum.vs", 1, 8, 2));
    perm_add(perm_named("vfredusum.vs", 3, 16, 4));
    perm_add(perm_named("vfredmin.vs", 5, 8, 6, '0, 1'b0));
    perm_add(perm_named("vfwredosum.vs", 7, 16, 9));
    finish();
  endtask

  task automatic test_perm_move_smoke();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    set_config(8, 64, 0);
    env.add(op_vi("vand", F6_VAND, 14, 14, 5'd7));
    perm_add(perm_named("vslideup.vi", 1, 2, 0, 64'd3));
    perm_add(perm_named("vslidedown.vi", 3, 4, 0, 64'd2));
    perm_add(perm_named("vslide1up.vx", 5, 6, 0, 64'h1234_5678_9abc_def0));
    perm_add(perm_named("vslide1down.vx", 7, 9, 0, 64'h0fed_cba9_8765_4321));
    perm_add(perm_named("vrgather.vi", 10, 11, 0, 64'd5));
    perm_add(perm_named("vrgather.vv", 12, 13, 14));
    perm_add(perm_named("vcompress.vm", 15, 16, 17));
    finish();
  endtask

  task automatic test_perm_mask_smoke();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    set_config(vlmax(8, 0), 8, 0);
    perm_add(perm_named("vmand.mm", 1, 2, 3));
    perm_add(perm_named("vmxor.mm", 4, 5, 6));
    perm_add(perm_named("vcpop.m", 5, 2, 0));
    perm_add(perm_named("vfirst.m", 5, 3, 0));
    perm_add(perm_named("vmsbf.m", 7, 9, 0));
    perm_add(perm_named("viota.m", 8, 9, 0));
    perm_add(perm_named("vid.v", 10, 0, 0));
    perm_add(perm_named("vmv.x.s", 5, 11, 0));
    perm_add(perm_named("vmv.s.x", 12, 0, 0, 64'h8765_4321_0fed_cba9));
    set_config(8, 32, 0);
    perm_add(perm_named("vfmv.f.s", 5, 13, 0));
    perm_add(perm_named("vfmv.s.f", 14, 0, 0, 64'hffff_ffff_3f80_0000));
    finish();
  endtask

  // ------------------------------------------------------------------
  // Directed tests per class

  // Integer and widening integer reductions at every SEW and LMUL, vl at
  // VLMAX, 1, odd and past VLMAX, masked and not, vd on a source now and then
  task automatic test_perm_red();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    prologue();
    fp_areas_reset();
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        for (int which = 0; which < 4; which++) begin
          if (!perm_config(sews[s], codes[c], perm_avl(sews[s], codes[c], which))) continue;
          foreach (perm_ops[k]) begin
            int vs2 = pick_reg();
            int vd = env.rng.range(1, 31);
            int vs1 = env.rng.range(0, 31);
            if (perm_ops[k].shape == PS_WRED && sews[s] == 64) continue;
            if (!(perm_ops[k].shape inside {PS_RED, PS_WRED})) continue;
            if (env.rng.chance(15)) vd = vs2;
            if (env.rng.chance(15)) vs1 = vd;
            perm_add(perm_item(perm_ops[k], vd, vs2, vs1, '0, env.rng.chance(50)));
          end
        end
        env.add(op_vv("vadd", F6_VADD, 16, 8, 24));
        perm_check();
      end
    end
    finish();
  endtask

  // FP reductions on random data of every kind, every SEW, LMUL and
  // rounding mode; the unordered sums follow the reduction tree
  task automatic test_perm_fred();
    /*verilator no_inline_task*/
    int sews[3] = '{16, 32, 64};
    int codes[5] = '{6, 0, 1, 2, 3};
    fp_mix_e mixes[2] = '{FP_TAME, FP_MIX};
    prologue();
    fp_areas_reset();
    foreach (sews[s]) begin
      foreach (mixes[m]) begin
        void'(fp_fill(sews[s], mixes[m]));
        foreach (codes[c]) begin
          if (!perm_config(sews[s], codes[c], perm_avl(sews[s], codes[c], env.rng.range(0, 3))))
            continue;
          for (bit [2:0] frm = 0; frm <= 4; frm++) begin
            foreach (perm_ops[k]) begin
              int vs2 = env.rng.chance(50) ? 8 : 16;
              if (perm_ops[k].shape == PS_FWRED && sews[s] == 64) continue;
              if (!(perm_ops[k].shape inside {PS_FRED, PS_FWRED})) continue;
              perm_add(perm_item(perm_ops[k], env.rng.range(1, 7), vs2, 24 + env.rng.range(0, 7),
                                '0, env.rng.chance(50), frm));
            end
          end
          perm_check();
        end
      end
    end
    finish();
  endtask

  // Ordered reductions over NaN payloads, quiet and signaling, and over
  // signed zeros, at every FP SEW, the zeros in every rounding mode. The
  // unordered sums and min and max take the same operands.
  task automatic test_perm_fred_nan();
    /*verilator no_inline_task*/
    int sews[3] = '{16, 32, 64};
    string names[6] = '{"vfredosum.vs", "vfredusum.vs", "vfredmin.vs", "vfredmax.vs",
                        "vfwredosum.vs", "vfwredusum.vs"};
    prologue();
    fp_areas_reset();
    foreach (sews[s]) begin
      int sew = sews[s];
      int count = VLEN / sew;
      for (int pattern = 0; pattern < 7; pattern++) begin
        bit [63:0] elements[$];
        bit [63:0] starts[$];
        int spot = env.rng.range(0, count - 1);
        int inactive[$];
        bit [2:0] first;
        bit [2:0] last;

        // Elements in v8, starts in v9 (SEW) and v10 (2 x SEW)
        for (int e = 0; e < count; e++) begin
          case (pattern)
            0: elements.push_back(fp_bits(env.rng.chance(50), 0, 0, sew));
            1: elements.push_back(fp_bits(1'b1, 0, 0, sew));
            2: begin
              bit [63:0] value = fp_ordinary(sew);
              elements.push_back(e % 2 == 0 ? value : elements[e-1] ^ (64'd1 << (sew - 1)));
            end
            default: elements.push_back(fp_ordinary(sew));
          endcase
        end
        case (pattern)
          3: elements[spot] = fp_qnan(sew, env.rng.chance(50));
          4: elements[spot] = fp_snan(sew, env.rng.chance(50));
          5: begin
            elements[spot] = fp_snan(sew);
            elements[(spot + 5) % count] = fp_qnan(sew, 1'b1);
          end
          default: ;
        endcase
        starts.push_back(pattern == 6 ? fp_snan(sew) :
                         (pattern < 3 ? fp_bits(env.rng.chance(50), 0, 0, sew) :
                          fp_ordinary(sew)));
        perm_load(8, sew, elements);
        perm_load(9, sew, starts);
        if (sew < 64) begin
          bit [63:0] wide_starts[$];
          wide_starts.push_back(pattern == 6 ? fp_snan(2 * sew) :
                                (pattern < 3 ? fp_bits(env.rng.chance(50), 0, 0, 2 * sew) :
                                 fp_ordinary(2 * sew)));
          perm_load(10, 2 * sew, wide_starts);
        end

        // v0 leaves the NaN inactive, and every other element active
        for (int e = 0; e < count; e++) if (e != spot) inactive.push_back(e);
        perm_mask_load(0, inactive);

        // A NaN result is the same in every rounding mode, so each NaN
        // pattern runs in one mode, a different one per SEW. The zero
        // patterns, whose sign depends on the mode, run in all five.
        first = pattern < 3 ? 3'd0 : 3'((pattern + s) % 5);
        last = pattern < 3 ? 3'd4 : first;
        for (bit [2:0] frm = first; frm <= last; frm++) begin
          set_config(count, sew, 0);
          foreach (names[k]) begin
            bit wide = k >= 4;
            if (wide && sew == 64) continue;
            perm_add(perm_named(names[k], 11 + k, 8, wide ? 10 : 9, '0, 1'b1, frm));
            perm_add(perm_named(names[k], 17 + k, 8, wide ? 10 : 9, '0, 1'b0, frm));
          end
          set_config(spot + 1, sew, 0);
          perm_add(perm_named("vfredosum.vs", 23, 8, 9, '0, 1'b1, frm));
          if (sew < 64) perm_add(perm_named("vfwredosum.vs", 24, 8, 10, '0, 1'b1, frm));
          perm_check();
        end
      end
    end
    finish();
  endtask

  // Design-review row R9: every FP reduction at every SEW with vl > 0 and no
  // active element, then with vl 0. vs1[0] is a signaling NaN, a quiet NaN
  // with a payload, -0 or an ordinary value.
  task automatic test_perm_fred_empty();
    /*verilator no_inline_task*/
    int sews[3] = '{16, 32, 64};
    int none[$];
    prologue();
    fp_areas_reset();
    perm_mask_load(0, none);
    foreach (sews[s]) begin
      int sew = sews[s];
      for (int pattern = 0; pattern < 4; pattern++) begin
        bit [63:0] starts[$];
        bit [63:0] wide_starts[$];
        case (pattern)
          0: begin
            starts.push_back(fp_snan(sew, 1'b1));
            wide_starts.push_back(fp_snan(2 * sew));
          end
          1: begin
            starts.push_back(fp_qnan(sew));
            wide_starts.push_back(fp_qnan(2 * sew, 1'b1));
          end
          2: begin
            starts.push_back(fp_bits(1'b1, 0, 0, sew));
            wide_starts.push_back(fp_bits(1'b1, 0, 0, 2 * sew));
          end
          default: begin
            starts.push_back(fp_ordinary(sew));
            wide_starts.push_back(fp_ordinary(2 * sew));
          end
        endcase
        perm_load(9, sew, starts);
        if (sew < 64) perm_load(10, 2 * sew, wide_starts);
        for (int pass = 0; pass < 3; pass++) begin
          int codes[3] = '{0, 3, 7};
          set_config(pass == 2 ? 0 : env.rng.range(1, vlmax(sew, codes[pass])), sew, codes[pass]);
          foreach (perm_ops[k]) begin
            bit wide = perm_ops[k].shape == PS_FWRED;
            if (!(perm_ops[k].shape inside {PS_FRED, PS_FWRED})) continue;
            if (wide && sew == 64) continue;
            perm_add(perm_item(perm_ops[k], 1 + k % 7, 16, wide ? 10 : 9, '0, 1'b0,
                              3'(env.rng.range(0, 4))));
            if (pass == 2)
              perm_add(perm_item(perm_ops[k], 1 + k % 7, 16, wide ? 10 : 9, '0, 1'b1,
                                3'(env.rng.range(0, 4))));
          end
        end
      end
    end

    // Integer reductions write nothing at vl 0 either
    set_config(0, 32, 1);
    foreach (perm_ops[k])
      if (perm_ops[k].shape inside {PS_RED, PS_WRED})
        perm_add(perm_item(perm_ops[k], 1 + k % 7, 16, 9, '0, env.rng.chance(50)));
    finish();
  endtask

  // Slides of every kind at every SEW and several LMULs, offsets 0, 1, near
  // and past VLMAX and above 2^63, masked and not
  task automatic test_perm_slide();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[5] = '{6, 0, 1, 2, 3};
    prologue();
    fp_areas_reset();
    void'(fp_fill(64, FP_MIX));
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        for (int which = 0; which < 3; which++) begin
          if (!perm_config(sews[s], codes[c], perm_avl(sews[s], codes[c], which))) continue;
          foreach (perm_ops[k]) begin
            for (int rep = 0; rep < 2; rep++) begin
              int vd = pick_reg();
              int vs2 = pick_reg();
              bit vm = env.rng.chance(50);
              bit [63:0] scalar = perm_offset();
              if (!(perm_ops[k].shape inside {PS_SLIDE_UP, PS_SLIDE_DOWN})) continue;
              if (perm_is_fp(perm_ops[k]) && sews[s] == 8) continue;
              while (vd == vs2 || (!vm && vd == 0)) vd = pick_reg();
              if (perm_ops[k].funct3 == F3_FVF) scalar = fp_scalar_of(sews[s]);
              else if (perm_ops[k].funct3 == F3_MVX) scalar = random_scalar();
              perm_add(perm_item(perm_ops[k], vd, vs2, 0, scalar, vm));
            end
          end
          perm_check();
        end
      end
    end
    finish();
  endtask

  // vrgather in all forms, vrgatherei16 and vcompress
  task automatic test_perm_gather();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[5] = '{6, 0, 1, 2, 3};
    prologue();
    fp_areas_reset();
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        for (int which = 0; which < 3; which++) begin
          int group;
          int index_eighths = lmul_eighths(codes[c]) * 16 / sews[s];
          int index_group = index_eighths / 8 < 1 ? 1 : index_eighths / 8;
          if (!perm_config(sews[s], codes[c], perm_avl(sews[s], codes[c], which))) continue;
          group = perm_group();

          // Indices at SEW in v24, at 16 bits in v16 (index group on its own)
          env.add(vl_whole(8, 64, 24, VA_INIT + 64'(24 * 64)));
          perm_tame_indices(24);
          perm_add(perm_named("vrgather.vv", 0, 8, 24));
          perm_add(perm_named("vrgather.vv", 16, 8, 24, '0, 1'b0));
          perm_add(perm_named("vrgather.vx", 16, 24, 0, perm_offset(), env.rng.chance(50)));
          perm_add(perm_named("vrgather.vx", 16, 24, 0, 64'(env.rng.range(0, 8))));
          perm_add(perm_named("vrgather.vi", 8, 24, 0, 64'(env.rng.range(0, 31)),
                             env.rng.chance(50)));

          if (index_eighths >= 1 && index_eighths <= 64) begin
            set_config(vlmax(16, lmul_code(index_eighths)), 16, lmul_code(index_eighths));
            env.add(op_vx("vand", F6_VAND, 24, 24, 64'(2 * vlmax(sews[s], codes[c]) - 1)));
            set_config(perm_avl(sews[s], codes[c], which), sews[s], codes[c]);
            if (!overlapped(8, real'(group), 24, real'(index_group)))
              perm_add(perm_named("vrgatherei16.vv", 8, 16, 24, '0, env.rng.chance(50)));
            perm_add(perm_named("vrgatherei16.vv", 16, 8, 24, '0, env.rng.chance(50)));
          end

          // Random, full and empty selections
          perm_add(perm_named("vcompress.vm", 8, 16, 1));
          perm_add(perm_named("vcompress.vm", 16, 8, 2));
          perm_add(perm_named("vmxnor.mm", 3, 3, 3));
          perm_add(perm_named("vcompress.vm", 8, 16, 3));
          perm_add(perm_named("vmxor.mm", 4, 4, 4));
          perm_add(perm_named("vcompress.vm", 16, 8, 4));
          perm_check();
        end
      end
    end
    finish();
  endtask

  // vcompress with every element selected at e8, m8, vl 512, so the packed
  // result ends exactly on the last group of vd
  task automatic test_perm_compress_full();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    set_config(512, 8, 3);
    perm_add(perm_named("vmxnor.mm", 3, 3, 3));
    perm_add(perm_named("vcompress.vm", 8, 16, 3));
    perm_check();
    finish();
  endtask

  // Mask logic, vcpop, vfirst, the set-first group, viota and vid
  task automatic test_perm_mask();
    /*verilator no_inline_task*/
    int configs[6][2] = '{'{8, 3}, '{8, 0}, '{16, 7}, '{32, 2}, '{64, 3}, '{16, 6}};
    prologue();
    fp_areas_reset();
    foreach (configs[n]) begin
      int sew = configs[n][0];
      int code = configs[n][1];
      if (!legal_config(sew, code)) continue;
      for (int which = 0; which < 4; which++) begin
        set_config(perm_avl(sew, code, which), sew, code, 1'b0, 1'b0);

        // Sparse masks in v4 and v5, an empty one in v6
        perm_add(perm_named("vmand.mm", 4, 1, 2));
        perm_add(perm_named("vmand.mm", 4, 4, 3));
        perm_add(perm_named("vmand.mm", 5, 4, 7));
        perm_add(perm_named("vmxor.mm", 6, 6, 6));
        foreach (perm_ops[k]) begin
          if (perm_ops[k].shape == PS_MASK_LOGIC)
            perm_add(perm_item(perm_ops[k], env.rng.range(1, 3), env.rng.range(0, 7),
                              env.rng.range(0, 7)));
        end
        for (int source = 4; source <= 7; source++) begin
          for (int masked = 0; masked < 2; masked++) begin
            perm_add(perm_named("vcpop.m", 5, source, 0, '0, masked == 0));
            perm_add(perm_named("vfirst.m", 5, source, 0, '0, masked == 0));
            perm_add(perm_named("vmsbf.m", 1, source, 0, '0, masked == 0));
            perm_add(perm_named("vmsif.m", 2, source, 0, '0, masked == 0));
            perm_add(perm_named("vmsof.m", 3, source, 0, '0, masked == 0));
          end
        end
        perm_add(perm_named("viota.m", 8, 4, 0));
        perm_add(perm_named("viota.m", 16, 1, 0, '0, 1'b0));
        perm_add(perm_named("viota.m", 24, 6, 0, '0, 1'b0));
        perm_add(perm_named("vid.v", 8, 0, 0, '0, 1'b0));
        perm_add(perm_named("vid.v", 16, 0, 0));
        perm_check();
      end
    end
    finish();
  endtask

  // vmv.x.s, vmv.s.x, vfmv.f.s and vfmv.s.f at every SEW and vl 0, with
  // boxed and unboxed FP scalars
  task automatic test_perm_scalar();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[3] = '{5, 0, 3};
    prologue();
    fp_areas_reset();
    void'(fp_fill(64, FP_MIX));
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        for (int which = 0; which < 2; which++) begin
          if (!perm_config(sews[s], codes[c], which == 0 ? 0 : perm_avl(sews[s], codes[c],
                                                                        env.rng.range(0, 3))))
            continue;
          for (int k = 0; k < 4; k++) begin
            perm_add(perm_named("vmv.x.s", 5, env.rng.range(0, 31), 0));
            perm_add(perm_named("vmv.s.x", env.rng.range(0, 31), 0, 0, random_scalar()));
            if (sews[s] == 8) continue;
            perm_add(perm_named("vfmv.f.s", 5, env.rng.range(0, 31), 0, '0, 1'b1,
                               3'(env.rng.range(0, 4))));
            perm_add(perm_named("vfmv.s.f", env.rng.range(0, 31), 0, 0, fp_scalar_of(sews[s]),
                               1'b1, 3'(env.rng.range(0, 4))));
          end
          perm_check();
        end
      end
    end
    finish();
  endtask

  // Issue row C5 for the permutation unit: vl 0 under mask-undisturbed
  // writes nothing and returns the scalars, and any vstart not zero makes
  // the instruction illegal, also at or above vl
  task automatic test_perm_vl0();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    for (int pass = 0; pass < 3; pass++) begin
      set_config(pass == 0 ? 0 : 4, 32, 1, 1'b0, 1'b0);
      foreach (perm_ops[k]) begin
        perm_op_t op = perm_ops[k];
        bit vm = k % 2 == 0 || op.shape inside {PS_COMPRESS, PS_MASK_LOGIC, PS_MV_X_S,
                                                 PS_MV_S_X, PS_FMV_F_S, PS_FMV_S_F};
        int vd = 8;
        int vs2 = 16;
        int vs1 = 24;
        bit [63:0] scalar = 64'd3;
        case (op.shape)
          PS_RED, PS_WRED, PS_FRED, PS_FWRED: vd = 1;
          PS_COMPRESS: vs1 = 4;
          PS_MASK_LOGIC, PS_MASK_SET: begin
            vd = 1;
            vs2 = 2;
            vs1 = 3;
          end
          PS_MASK_SCALAR, PS_MV_X_S, PS_FMV_F_S: vd = 5;
          PS_IOTA: vs2 = 2;
          default: ;
        endcase
        if (op.funct3 == F3_FVF) scalar = fp_scalar_of(32);
        if (pass == 1) env.add(csrwi(CSR_VSTART, 5'd2));
        if (pass == 2) env.add(csrwi(CSR_VSTART, 5'd9));
        perm_add(perm_item(op, vd, vs2, vs1, scalar, vm, 3'(k % 5)));
        env.add(csrr(CSR_VSTART));
      end
    end
    finish();
  endtask

  // ------------------------------------------------------------------
  // Hazards

  // A slide-down and reductions behind producers that are still writing
  // their source, then vrgather and vcompress reading registers an older
  // divide, load or add is still writing, and a younger writer of their
  // sources behind them
  task automatic test_perm_chain();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    void'(fp_fill(64, FP_TAME));
    set_config(vlmax(64, 1), 64, 1);

    // Long producers: divide, LMUL 8 FMA and a load
    env.add(fp_named_vv("vfdiv", 8, 16, 18));
    perm_add(perm_named("vslidedown.vi", 12, 8, 0, 64'd3));
    perm_add(perm_named("vredsum.vs", 1, 8, 2));
    perm_add(perm_named("vfredosum.vs", 3, 8, 4));
    perm_add(perm_named("vfredusum.vs", 5, 8, 6, '0, 1'b0));
    set_config(vlmax(64, 3), 64, 3);
    env.add(fp_named_vv("vfmacc", 8, 16, 24));
    perm_add(perm_named("vslidedown.vx", 16, 8, 0, 64'd37));
    perm_add(perm_named("vredmax.vs", 1, 8, 2));
    perm_add(perm_named("vfredusum.vs", 3, 8, 4));
    env.add(vload(64, 24, VA_DATA + 64'h200));
    perm_add(perm_named("vslidedown.vi", 16, 24, 0, 64'd9, 1'b0));
    perm_add(perm_named("vredsum.vs", 1, 24, 1));
    perm_add(perm_named("vslideup.vi", 8, 24, 0, 64'd5));
    run_program();

    // Gathers and compress on sources still being written
    set_config(vlmax(64, 1), 64, 1);
    env.add(fp_named_vv("vfdiv", 8, 16, 18));
    env.add(op_vi("vand", F6_VAND, 12, 20, 5'd15));
    perm_add(perm_named("vrgather.vv", 24, 8, 12));
    env.add(op_vi("vmseq", F6_VMSEQ, 4, 12, 5'd3));
    perm_add(perm_named("vcompress.vm", 26, 8, 4));
    perm_add(perm_named("vrgatherei16.vv", 28, 8, 12));
    env.add(op_vv("vadd", F6_VADD, 8, 16, 16));
    env.add(op_vv("vadd", F6_VADD, 12, 16, 16));
    run_program();

    set_config(vlmax(32, 3), 32, 3);
    env.add(vload(32, 8, VA_DATA + 64'h1000));
    env.add(op_vx("vand", F6_VAND, 16, 16, 64'd255));
    perm_add(perm_named("vrgather.vv", 24, 8, 16, '0, 1'b0));
    perm_add(perm_named("vcompress.vm", 0, 8, 16));
    env.add(vload(32, 8, VA_DATA + 64'h2000));
    perm_add(perm_named("vrgather.vx", 16, 8, 0, 64'd100));
    env.add(op_vv("vadd", F6_VADD, 8, 24, 0));
    perm_add(perm_named("vslideup.vx", 24, 8, 0, 64'd17));
    env.add(op_vv("vadd", F6_VADD, 8, 16, 16));
    run_program();

    // Back-to-back instructions of one engine and switches between engines
    set_config(vlmax(16, 2), 16, 2);
    for (int k = 0; k < 40; k++) perm_add(random_perm_op());
    finish();
  endtask

  // ------------------------------------------------------------------
  // Random mix

  task automatic test_random_perm();
    /*verilator no_inline_task*/
    bit more;
    prologue();
    fp_areas_reset();
    random_map(1'b0);
    make_hot_bases(1'b0);
    void'(fp_fill(64, FP_MIX));
    fp_random_config();
    do begin
      for (int k = 0; k < 700; k++) begin
        int kind = env.rng.range(0, 99);
        if (kind < 6) fp_random_config();
        else if (kind < 8) void'(fp_fill(gen_sew == 8 ? 16 : gen_sew, FP_MIX));
        else if (kind < 55) perm_add(random_perm_op());
        else if (kind < 70) env.add(random_alu());
        else if (kind < 82) env.add(fp_random_op());
        else if (kind < 94) env.add(random_mem());
        else fp_keep(8 * env.rng.range(0, 3));
      end
      another_round(more);
    end while (more);
    finish();
  endtask

  // ------------------------------------------------------------------
  // Chaining latency, design-review row R12. A reduction and a slide-up at
  // LMUL 8 read their source group by group behind the producer, and the
  // first read of the group the producer wrote first must come within 3
  // cycles of that write, measured inside the block as chain_latency does.
  task automatic test_perm_chain_latency();
    /*verilator no_inline_task*/
    longint direct[4] = '{-1, -1, -1, -1};
    string  pairs[4] = '{"vadd to vredsum at LMUL 8", "vfadd to vfredosum at LMUL 8",
                         "vfadd to vfredusum at LMUL 8", "vadd to vslideup at LMUL 8"};
    string  metrics[4] = '{"redsum", "fredosum", "fredusum", "slideup"};
    prologue();
    fp_areas_reset();
    quiet_world();
    void'(fp_fill(64, FP_TAME));
    set_config(vlmax(64, 3), 64, 3);
    run_program();
    foreach (pairs[p]) begin
      for (int rep = 0; rep < 4; rep++) begin
        arm_chain(register_groups(8, 8));
        case (p)
          0: begin
            env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
            perm_add(perm_named("vredsum.vs", 1, 8, 2));
          end
          1: begin
            env.add(fp_named_vv("vfadd", 8, 16, 24));
            perm_add(perm_named("vfredosum.vs", 1, 8, 2));
          end
          2: begin
            env.add(fp_named_vv("vfadd", 8, 16, 24));
            perm_add(perm_named("vfredusum.vs", 1, 8, 2));
          end
          default: begin
            env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
            perm_add(perm_named("vslideup.vi", 16, 8, 0, 64'd3));
          end
        endcase
        run_program();
        take_chain(direct[p], pairs[p]);
      end
    end
    foreach (pairs[p]) $display("METRIC chain_latency_%s %0d target 3", metrics[p], direct[p]);
    finish();
    foreach (direct[p])
      if (direct[p] > 3)
        env.fail($sformatf("%s: consumer read its group %0d cycles after the producer's first write, target 3",
                           pairs[p], direct[p]));
  endtask

  task automatic run_perm_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "perm_red_smoke": test_perm_red_smoke();
      "perm_move_smoke": test_perm_move_smoke();
      "perm_mask_smoke": test_perm_mask_smoke();
      "perm_red": test_perm_red();
      "perm_fred": test_perm_fred();
      "perm_fred_nan": test_perm_fred_nan();
      "perm_fred_empty": test_perm_fred_empty();
      "perm_slide": test_perm_slide();
      "perm_gather": test_perm_gather();
      "perm_compress_full": test_perm_compress_full();
      "perm_mask": test_perm_mask();
      "perm_scalar": test_perm_scalar();
      "perm_vl0": test_perm_vl0();
      "perm_chain": test_perm_chain();
      "random_perm": test_random_perm();
      "perm_chain_latency": test_perm_chain_latency();
      default: found = 1'b0;
    endcase
  endtask
