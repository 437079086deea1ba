// Write-after-read hazards behind long readers, reached from run_war_test

  typedef enum int {
    WAR_ALU,
    WAR_IMUL,
    WAR_FMA,
    WAR_FDIV,
    WAR_PERM,
    WAR_LSU
  } war_unit_e;

  typedef enum int {
    WAR_PACE_NONE,
    WAR_PACE_FDIV,
    WAR_PACE_IDIV
  } war_pace_e;

  typedef struct {
    string      label;
    war_unit_e  unit;
    int         sew;
    int         code;
    int         avl;
    prog_item_t reader;
    war_pace_e  pace;
    int         pace_reg;
    int         pace_regs;
    int         target;
    int         target_regs;
    int         target_sew;
    int         tame_reg;
    int         tame_sew;
    int         tame_regs;
    bit [63:0]  tame_mask;
    bit         again;
  } war_case_t;

  war_case_t war_cases[$];

  // Register count to LMUL code
  function automatic int war_code(int regs);
    /*verilator no_inline_task*/
    return lmul_code(regs * 8);
  endfunction

  function automatic void war_add(string label, war_unit_e unit, int sew, int code, int avl,
                                  prog_item_t reader, int pace_reg, int pace_regs, int target,
                                  int target_regs);
    /*verilator no_inline_task*/
    war_case_t c;
    c.label = label;
    c.unit = unit;
    c.sew = sew;
    c.code = code;
    c.avl = avl;
    c.reader = reader;
    c.pace = pace_reg < 0 ? WAR_PACE_NONE : unit == WAR_FDIV ? WAR_PACE_IDIV : WAR_PACE_FDIV;
    c.pace_reg = pace_reg;
    c.pace_regs = pace_regs;
    c.target = target;
    c.target_regs = target_regs;
    c.target_sew = 64;
    c.tame_reg = -1;
    war_cases.push_back(c);
  endfunction

  // The last case reads an index or gather table, which the round first
  // tames with a vand at SEW. When the table is the target, the writer moves
  // every index by 8 at that SEW instead of flipping it.
  function automatic void war_tame(int vreg, int sew, int regs, bit [63:0] mask);
    /*verilator no_inline_task*/
    war_cases[$].tame_reg = vreg;
    war_cases[$].tame_sew = sew;
    war_cases[$].tame_regs = regs;
    war_cases[$].tame_mask = mask;
    if (vreg == war_cases[$].target) war_cases[$].target_sew = sew;
  endfunction

  // The last case runs its reader once more behind the writer
  function automatic void war_again();
    /*verilator no_inline_task*/
    war_cases[$].again = 1'b1;
  endfunction

  // ------------------------------------------------------------------
  // Case tables. Registers: the reader writes v8 and reads v16, v24 and v0,
  // and the pace producer writes the register named by pace_reg.

  function automatic void war_unit_cases();
    /*verilator no_inline_task*/
    // Integer ALU
    war_add("vadd.vv, vs2", WAR_ALU, 64, 3, 64, op_vv("vadd", F6_VADD, 8, 16, 24), 24, 8, 16, 8);
    war_add("vadd.vv, vs1", WAR_ALU, 64, 3, 64, op_vv("vadd", F6_VADD, 8, 16, 24), 16, 8, 24, 8);
    war_add("vadd.vv, vl ends in a register", WAR_ALU, 64, 3, 37,
            op_vv("vadd", F6_VADD, 8, 16, 24), 24, 8, 16, 8);
    war_add("vadd.vv, mask", WAR_ALU, 16, 3, 256, op_vv("vadd", F6_VADD, 8, 16, 24, 1'b0), 24,
            8, 0, 1);
    war_add("vadd.vv, mask of two groups", WAR_ALU, 8, 3, 512,
            op_vv("vadd", F6_VADD, 8, 16, 24, 1'b0), 24, 8, 0, 1);
    war_add("vadd.vv, mask, vl ends in the second group", WAR_ALU, 8, 3, 300,
            op_vv("vadd", F6_VADD, 8, 16, 24, 1'b0), 24, 8, 0, 1);
    war_add("vsub.vv, v0 as vs2 and mask", WAR_ALU, 16, 3, 235,
            op_vv("vsub", F6_VSUB, 24, 0, 8, 1'b0), 8, 8, 0, 1);
    war_add("vsub.vv, v0 group as vs2 and mask, whole group written", WAR_ALU, 16, 3, 235,
            op_vv("vsub", F6_VSUB, 24, 0, 8, 1'b0), 8, 8, 0, 8);
    war_add("vadc.vvm, carry", WAR_ALU, 32, 3, 128, op_vv("vadc.vvm", F6_VADC, 8, 16, 24, 1'b0),
            24, 8, 0, 1);
    war_add("vmerge.vvm, select", WAR_ALU, 64, 3, 64,
            op_vv("vmerge.vvm", F6_VMERGE, 8, 16, 24, 1'b0), 16, 8, 0, 1);
    war_add("vmadc.vvm, carry", WAR_ALU, 8, 3, 512, op_vv("vmadc.vvm", F6_VMADC, 8, 16, 24, 1'b0),
            24, 8, 0, 1);
    war_add("vmseq.vv, vs2", WAR_ALU, 64, 3, 64, op_vv("vmseq", F6_VMSEQ, 8, 16, 24), 24, 8, 16,
            8);
    war_add("vwadd.vv, narrow vs2", WAR_ALU, 32, 2, 64,
            op_vv("vwadd", F6_VWADD, 8, 16, 24, 1'b1, F3_MVV), 24, 4, 16, 4);
    war_add("vwadd.wv, narrow vs1", WAR_ALU, 32, 2, 64,
            op_vv("vwadd.wv", F6_VWADD_W, 8, 16, 24, 1'b1, F3_MVV), 16, 8, 24, 4);
    war_add("vwaddu.vv, mask", WAR_ALU, 8, 2, 256,
            op_vv("vwaddu", F6_VWADDU, 8, 16, 24, 1'b0, F3_MVV), 24, 4, 0, 1);
    war_add("vnsrl.wv, wide vs2", WAR_ALU, 32, 2, 64, op_vv("vnsrl.wv", F6_VNSRL, 8, 16, 24), 24,
            4, 16, 8);
    war_add("vnsrl.wv, shift vs1", WAR_ALU, 32, 2, 64, op_vv("vnsrl.wv", F6_VNSRL, 8, 16, 24),
            16, 8, 24, 4);
    war_add("vnclipu.wv, wide vs2", WAR_ALU, 16, 2, 128,
            op_vv("vnclipu.wv", F6_VNCLIPU, 8, 16, 24), 24, 4, 16, 8);
    war_add("vzext.vf8", WAR_ALU, 64, 3, 64, vext(1'b0, 8, 8, 16), 8, 8, 16, 1);
    war_add("vsext.vf2, vl ends in a register", WAR_ALU, 64, 3, 45, vext(1'b1, 2, 8, 16), 8, 8,
            16, 4);
    war_add("vmv8r.v", WAR_ALU, 64, 0, 8, vmvnr(8, 16, 8), 8, 8, 16, 8);
    war_add("vmv2r.v", WAR_ALU, 64, 0, 8, vmvnr(8, 16, 2), 8, 2, 16, 2);

    // Integer multiply
    war_add("vmul.vv, vs2", WAR_IMUL, 64, 3, 64, op_vv("vmul", F6_VMUL, 8, 16, 24, 1'b1, F3_MVV),
            24, 8, 16, 8);
    war_add("vmul.vv, vs1", WAR_IMUL, 64, 3, 64, op_vv("vmul", F6_VMUL, 8, 16, 24, 1'b1, F3_MVV),
            16, 8, 24, 8);
    war_add("vmacc.vv, accumulator", WAR_IMUL, 32, 3, 128,
            op_vv("vmacc", F6_VMACC, 8, 24, 16, 1'b1, F3_MVV), 24, 8, 8, 8);
    war_add("vmul.vv, mask", WAR_IMUL, 32, 3, 128,
            op_vv("vmul", F6_VMUL, 8, 16, 24, 1'b0, F3_MVV), 24, 8, 0, 1);
    war_add("vrem.vv, v0 as vs1 and mask", WAR_IMUL, 32, 3, 128,
            op_vv("vrem", F6_VREM, 16, 16, 0, 1'b0, F3_MVV), 16, 8, 0, 1);
    war_add("vmul.vv, v0 as vs2 and mask", WAR_IMUL, 16, 3, 256,
            op_vv("vmul", F6_VMUL, 8, 0, 24, 1'b0, F3_MVV), 24, 8, 0, 1);
    war_add("vwmul.vv, narrow vs2", WAR_IMUL, 32, 2, 64,
            op_vv("vwmul", F6_VWMUL, 8, 16, 24, 1'b1, F3_MVV), 24, 4, 16, 4);
    war_add("vwmacc.vv, narrow vs1", WAR_IMUL, 16, 2, 128,
            op_vv("vwmacc", F6_VWMACC, 8, 24, 16, 1'b1, F3_MVV), 24, 4, 16, 4);
    war_add("vdivu.vv, divisor", WAR_IMUL, 64, 3, 64,
            op_vv("vdivu", F6_VDIVU, 8, 16, 24, 1'b1, F3_MVV), -1, 0, 24, 8);
    war_add("vsmul.vv, vl ends in a register", WAR_IMUL, 16, 3, 150,
            op_vv("vsmul", F6_VSMUL, 8, 16, 24), 24, 8, 16, 8);

    // FMA
    war_add("vfadd.vv, vs2", WAR_FMA, 64, 3, 64, fp_named_vv("vfadd", 8, 16, 24), 24, 8, 16, 8);
    war_add("vfadd.vv, vs1", WAR_FMA, 64, 3, 64, fp_named_vv("vfadd", 8, 16, 24), 16, 8, 24, 8);
    war_add("vfmacc.vv, accumulator", WAR_FMA, 32, 3, 128, fp_named_vv("vfmacc", 8, 24, 16), 24,
            8, 8, 8);
    war_add("vfmacc.vv, vs2 behind the accumulator", WAR_FMA, 64, 3, 64,
            fp_named_vv("vfmacc", 8, 24, 16), 8, 8, 24, 8);
    war_add("vfmacc.vf, vs2", WAR_FMA, 32, 3, 128,
            fp_named_vf("vfmacc", 8, 16, 64'hffff_ffff_3fc0_0000), 8, 8, 16, 8);
    war_add("vfmul.vv, mask", WAR_FMA, 16, 3, 256, fp_named_vv("vfmul", 8, 16, 24, 1'b0), 24, 8,
            0, 1);
    war_add("vfadd.vv, v0 as vs2 and mask", WAR_FMA, 64, 3, 64,
            fp_named_vv("vfadd", 8, 0, 16, 1'b0), 16, 8, 0, 1);
    war_add("vfwmacc.vv, narrow vs1", WAR_FMA, 32, 2, 64, fp_named_vv("vfwmacc", 8, 24, 16), 24,
            4, 16, 4);
    war_add("vfwadd.wv, narrow vs1", WAR_FMA, 32, 2, 64, fp_named_vv("vfwadd.w", 8, 16, 24), 16,
            8, 24, 4);
    war_add("vfmacc.vf, vs2 read again behind the writer", WAR_FMA, 64, 1, 16,
            fp_named_vf("vfmacc", 8, 16, F64_ONE), 8, 2, 16, 2);
    war_again();
    war_add("vfmacc.vf, vs2 read again behind the writer", WAR_FMA, 32, 2, 64,
            fp_named_vf("vfmacc", 8, 16, 64'hffff_ffff_3fc0_0000), 8, 4, 16, 4);
    war_again();
    war_add("vfwmul.vv, mask", WAR_FMA, 16, 2, 128, fp_named_vv("vfwmul", 8, 16, 24, 1'b0), 24,
            4, 0, 1);
    war_add("vfsub.vv, vl ends in a register", WAR_FMA, 32, 3, 77,
            fp_named_vv("vfsub", 8, 16, 24), 24, 8, 16, 8);

    // FP divide unit, paced by its own divides or by the integer divider
    war_add("vfdiv.vv, vs1", WAR_FDIV, 64, 3, 64, fp_named_vv("vfdiv", 8, 16, 24), -1, 0, 24, 8);
    war_add("vfdiv.vv, vs2", WAR_FDIV, 64, 3, 64, fp_named_vv("vfdiv", 8, 16, 24), -1, 0, 16, 8);
    war_add("vfdiv.vv, mask", WAR_FDIV, 32, 3, 128, fp_named_vv("vfdiv", 8, 16, 24, 1'b0), -1, 0,
            0, 1);
    war_add("vfdiv.vv, v0 as vs2 and mask", WAR_FDIV, 64, 3, 64,
            fp_named_vv("vfdiv", 8, 0, 16, 1'b0), -1, 0, 0, 1);
    war_add("vfsgnj.vv, vs2", WAR_FDIV, 64, 3, 64, fp_named_vv("vfsgnj", 8, 16, 24), 24, 8, 16,
            8);
    war_add("vmflt.vv, mask", WAR_FDIV, 64, 3, 64, fp_named_vv("vmflt", 8, 16, 24, 1'b0), 24, 8,
            0, 1);
    war_add("vfncvt.f.f.w, wide vs2", WAR_FDIV, 32, 2, 64, fp_named_vv("vfncvt.f.f.w", 8, 16, 0),
            8, 4, 16, 8);
    war_add("vfwcvt.f.f.v, narrow vs2", WAR_FDIV, 32, 2, 64,
            fp_named_vv("vfwcvt.f.f.v", 8, 16, 0), 8, 8, 16, 4);
    war_add("vfsqrt.v, vl ends in a register", WAR_FDIV, 16, 3, 99,
            fp_named_vv("vfsqrt.v", 8, 16, 0), -1, 0, 16, 8);
  endfunction

  function automatic void war_perm_cases();
    /*verilator no_inline_task*/
    // Reductions
    war_add("vredsum.vs, vs1", WAR_PERM, 64, 3, 64, perm_named("vredsum.vs", 8, 16, 24), 16, 8,
            24, 1);
    war_add("vredsum.vs, mask", WAR_PERM, 64, 3, 64, perm_named("vredsum.vs", 8, 16, 24, 0,
            1'b0), 16, 8, 0, 1);
    war_add("vredmaxu.vs, mask, vl ends in a register", WAR_PERM, 8, 3, 300,
            perm_named("vredmaxu.vs", 8, 16, 24, 0, 1'b0), 16, 8, 0, 1);
    war_add("vfredosum.vs, vs1 in the last register of vs2", WAR_PERM, 32, 3, 128,
            perm_named("vfredosum.vs", 8, 16, 23), 16, 7, 23, 1);
    war_add("vwredsum.vs, vs1", WAR_PERM, 32, 3, 128, perm_named("vwredsum.vs", 8, 16, 24), 16,
            8, 24, 1);
    war_add("vfredosum.vs, vs1", WAR_PERM, 64, 3, 64, perm_named("vfredosum.vs", 8, 16, 24), 16,
            8, 24, 1);
    war_add("vfredusum.vs, mask", WAR_PERM, 32, 3, 128,
            perm_named("vfredusum.vs", 8, 16, 24, 0, 1'b0), 16, 8, 0, 1);
    war_add("vfwredosum.vs, mask", WAR_PERM, 16, 3, 256,
            perm_named("vfwredosum.vs", 8, 16, 24, 0, 1'b0), 16, 8, 0, 1);

    // Slides, paced by an older writer of their destination
    war_add("vslideup.vx 3", WAR_PERM, 64, 3, 64, perm_named("vslideup.vx", 8, 16, 0, 64'd3), 8,
            8, 16, 8);
    war_add("vslideup.vx 37", WAR_PERM, 64, 3, 64, perm_named("vslideup.vx", 8, 16, 0, 64'd37),
            8, 8, 16, 8);
    war_add("vslideup.vi 5, mask", WAR_PERM, 32, 3, 128,
            perm_named("vslideup.vi", 8, 16, 0, 64'd5, 1'b0), 8, 8, 0, 1);
    war_add("vslidedown.vx 3", WAR_PERM, 64, 3, 64, perm_named("vslidedown.vx", 8, 16, 0, 64'd3),
            8, 8, 16, 8);
    war_add("vslidedown.vx 37", WAR_PERM, 64, 3, 64,
            perm_named("vslidedown.vx", 8, 16, 0, 64'd37), 8, 8, 16, 8);
    war_add("vslidedown.vi 9, mask, vl ends in a register", WAR_PERM, 16, 3, 201,
            perm_named("vslidedown.vi", 8, 16, 0, 64'd9, 1'b0), 8, 8, 0, 1);
    war_add("vslide1up.vx", WAR_PERM, 32, 3, 128, perm_named("vslide1up.vx", 8, 16, 0, 64'd77),
            8, 8, 16, 8);
    war_add("vslide1down.vx", WAR_PERM, 32, 3, 128,
            perm_named("vslide1down.vx", 8, 16, 0, 64'd77), 8, 8, 16, 8);

    // Gathers, whose source is read out of order
    war_add("vrgather.vv, source", WAR_PERM, 64, 3, 64, perm_named("vrgather.vv", 8, 16, 24), 24,
            8, 16, 8);
    war_tame(24, 64, 8, 64'd63);
    war_add("vrgather.vv, index", WAR_PERM, 64, 3, 64, perm_named("vrgather.vv", 8, 16, 24), 8,
            8, 24, 8);
    war_tame(24, 64, 8, 64'd63);
    war_add("vrgather.vv, mask", WAR_PERM, 32, 3, 128,
            perm_named("vrgather.vv", 8, 16, 24, 0, 1'b0), 8, 8, 0, 1);
    war_tame(24, 32, 8, 64'd127);
    war_add("vrgather.vx, source", WAR_PERM, 64, 3, 64, perm_named("vrgather.vx", 8, 16, 0,
            64'd37), 8, 8, 16, 8);
    war_add("vrgatherei16.vv, source", WAR_PERM, 64, 3, 64,
            perm_named("vrgatherei16.vv", 8, 16, 24), 8, 8, 16, 8);
    war_tame(24, 16, 2, 64'd63);
    war_add("vrgatherei16.vv, index read by four steps", WAR_PERM, 64, 3, 64,
            perm_named("vrgatherei16.vv", 8, 16, 24), 8, 8, 24, 2);
    war_tame(24, 16, 2, 64'd63);
    war_add("vrgatherei16.vv, index of two groups a step", WAR_PERM, 8, 2, 256,
            perm_named("vrgatherei16.vv", 8, 16, 24), 8, 4, 24, 8);
    war_tame(24, 16, 8, 64'd255);

    war_add("vrgatherei16.vv, index inside the source", WAR_PERM, 64, 3, 64,
            perm_named("vrgatherei16.vv", 8, 16, 22), 8, 8, 22, 2);
    war_tame(22, 16, 2, 64'd63);
    war_add("vrgather.vv, index is the source", WAR_PERM, 64, 3, 64,
            perm_named("vrgather.vv", 8, 16, 16), 8, 8, 16, 8);
    war_tame(16, 64, 8, 64'd63);

    // Compress and the mask engine
    war_add("vcompress.vm, mask", WAR_PERM, 64, 3, 64, perm_named("vcompress.vm", 8, 16, 24), 16,
            8, 24, 1);
    war_add("vcompress.vm, source", WAR_PERM, 64, 3, 64, perm_named("vcompress.vm", 8, 16, 24),
            16, 8, 16, 8);
    war_add("vcompress.vm, mask in the last register of the source", WAR_PERM, 64, 3, 64,
            perm_named("vcompress.vm", 8, 16, 23), 16, 7, 23, 1);
    war_add("vcompress.vm, mask of two groups", WAR_PERM, 8, 3, 400,
            perm_named("vcompress.vm", 8, 16, 24), 16, 8, 24, 1);
    war_add("vcompress.vm, v0 as mask source", WAR_PERM, 32, 3, 128,
            perm_named("vcompress.vm", 8, 16, 0), 16, 8, 0, 1);
    war_add("vmand.mm, vs1", WAR_PERM, 8, 3, 512, perm_named("vmand.mm", 8, 16, 24), 16, 1, 24,
            1);
    war_add("vmxor.mm, v0 as vs2", WAR_PERM, 8, 3, 512, perm_named("vmxor.mm", 8, 0, 24), 24, 1,
            0, 1);
    war_add("viota.m, source", WAR_PERM, 64, 3, 64, perm_named("viota.m", 8, 16, 0), 8, 8, 16, 1);
    war_add("viota.m, mask", WAR_PERM, 32, 3, 128, perm_named("viota.m", 8, 16, 0, 0, 1'b0), 8,
            8, 0, 1);
    war_add("viota.m, v0 as source and mask, vl ends in a register", WAR_PERM, 64, 3, 45,
            perm_named("viota.m", 8, 0, 0, 0, 1'b0), 8, 8, 0, 1);
    war_add("vid.v, mask", WAR_PERM, 64, 3, 64, perm_named("vid.v", 8, 0, 0, 0, 1'b0), 8, 8, 0, 1);
    war_add("vmsbf.m, mask", WAR_PERM, 8, 3, 512, perm_named("vmsbf.m", 8, 16, 0, 0, 1'b0), 16, 1,
            0, 1);
    war_add("vcpop.m, source of two groups", WAR_PERM, 8, 3, 512, perm_named("vcpop.m", 5, 16,
            0), 16, 1, 16, 1);
  endfunction

  function automatic void war_mem_cases();
    /*verilator no_inline_task*/
    bit [63:0] base = VA_DATA + 64'h4000;

    // Store data, paced by its own producer
    war_add("vse64.v, data", WAR_LSU, 64, 3, 64, vstore(64, 16, base), 16, 8, 16, 8);
    war_add("vse64.v, data, vl ends in a register", WAR_LSU, 64, 3, 37, vstore(64, 16, base), 16,
            8, 16, 8);
    war_add("vse64.v, mask", WAR_LSU, 64, 3, 64, vstore(64, 16, base, 1'b0), 16, 8, 0, 1);
    war_add("vse8.v, data of EMUL 2", WAR_LSU, 32, 3, 128, vstore(8, 16, base), 16, 2, 16, 2);
    war_add("vsse64.v, data", WAR_LSU, 64, 3, 64, strided(1'b1, 64, 1, 16, base, 64'd24), 16, 8,
            16, 8);
    war_add("vsse32.v, mask", WAR_LSU, 32, 3, 128, strided(1'b1, 32, 1, 16, base, -64'sd12,
            1'b0), 16, 8, 0, 1);
    war_add("vsm.v, two groups", WAR_LSU, 8, 3, 512, vsm(16, base), 16, 1, 16, 1);
    war_add("vs4r.v, data", WAR_LSU, 64, 3, 64, vs_whole(4, 16, base), 16, 4, 16, 4);
    war_add("vse64.v, v0 as data and mask", WAR_LSU, 64, 3, 64, vstore(64, 0, base, 1'b0), 1, 7,
            0, 1);
    war_add("vse8.v, v0 as data and mask of two groups", WAR_LSU, 8, 3, 512,
            vstore(8, 0, base, 1'b0), 1, 7, 0, 1);
    war_add("vsseg4e64.v, field 2", WAR_LSU, 64, 1, 16, segment(1'b1, 64, 4, 8, base), 8, 2, 12,
            2);
    war_add("vsseg4e64.v, field 3", WAR_LSU, 64, 1, 16, segment(1'b1, 64, 4, 8, base), 8, 2, 14,
            2);
    war_add("vsseg2e32.v, mask", WAR_LSU, 32, 2, 64, segment(1'b1, 32, 2, 8, base, 1'b0), 8, 4, 0,
            1);
    war_add("vssseg3e16.v, field 1", WAR_LSU, 16, 1, 32, mem_item(1'b1, MOP_STRIDED, 16, 3, 8,
            base, 64'd40), 8, 2, 10, 2);

    // Masked loads, paced by an older writer of their destination
    war_add("vlseg3e32.v, mask", WAR_LSU, 32, 1, 32, segment(1'b0, 32, 3, 8, base, 1'b0), 8, 6, 0,
            1);
    war_add("vle64.v, mask", WAR_LSU, 64, 3, 64, vload(64, 8, base, 1'b0), 8, 8, 0, 1);
    war_add("vle8.v, mask of two groups, vl ends in the second", WAR_LSU, 8, 3, 300,
            vload(8, 8, base, 1'b0), 8, 8, 0, 1);
    war_add("vlse32.v, mask", WAR_LSU, 32, 3, 128, strided(1'b0, 32, 1, 8, base, 64'd20, 1'b0), 8,
            8, 0, 1);

    // Index registers, tamed to small aligned offsets. Stores use the ordered
    // form, because the tamed offsets repeat.
    war_add("vluxei8.v, index read by eight steps", WAR_LSU, 64, 3, 64,
            indexed(1'b0, 1'b0, 8, 1, 8, base, 24), 8, 8, 24, 1);
    war_tame(24, 8, 1, 64'hf0);
    war_add("vluxei64.v, index", WAR_LSU, 64, 3, 64, indexed(1'b0, 1'b0, 64, 1, 8, base, 24), 8,
            8, 24, 8);
    war_tame(24, 64, 8, 64'h7f8);
    war_add("vloxei16.v, index, vl ends in a register", WAR_LSU, 32, 3, 45,
            indexed(1'b0, 1'b1, 16, 1, 8, base, 24), 8, 8, 24, 4);
    war_tame(24, 16, 4, 64'h3fc);
    war_add("vluxei16.v, mask", WAR_LSU, 16, 3, 256, indexed(1'b0, 1'b0, 16, 1, 8, base, 24,
            1'b0), 8, 8, 0, 1);
    war_tame(24, 16, 8, 64'hffe);
    war_add("vluxei8.v, v0 as index and mask", WAR_LSU, 8, 3, 512,
            indexed(1'b0, 1'b0, 8, 1, 8, base, 0, 1'b0), 8, 8, 0, 1);
    war_add("vsoxei8.v, index read by eight steps", WAR_LSU, 64, 3, 64,
            indexed(1'b1, 1'b1, 8, 1, 16, base, 24), 16, 8, 24, 1);
    war_tame(24, 8, 1, 64'hf8);
    war_add("vsoxei32.v, index", WAR_LSU, 32, 3, 128, indexed(1'b1, 1'b1, 32, 1, 16, base, 24),
            16, 8, 24, 8);
    war_tame(24, 32, 8, 64'hffc);
    war_add("vsoxei16.v, mask", WAR_LSU, 32, 3, 128, indexed(1'b1, 1'b1, 16, 1, 16, base, 24,
            1'b0), 16, 8, 0, 1);
    war_tame(24, 16, 4, 64'h7fc);
    war_add("vsoxei8.v, index inside the data", WAR_LSU, 64, 3, 64,
            indexed(1'b1, 1'b1, 8, 1, 16, base, 16), 17, 7, 16, 1);
    war_tame(16, 8, 1, 64'hf8);
    war_add("vsoxei8.v, index inside the data, read after its data", WAR_LSU, 64, 3, 64,
            indexed(1'b1, 1'b1, 8, 1, 16, base, 20), 21, 3, 20, 1);
    war_tame(20, 8, 1, 64'hf8);
    war_add("vsoxei8.v, v0 as index and mask", WAR_LSU, 8, 3, 512,
            indexed(1'b1, 1'b1, 8, 1, 16, base, 0, 1'b0), 16, 8, 0, 1);
    war_add("vsoxseg2ei8.v, index inside field 0", WAR_LSU, 32, 2, 64,
            indexed(1'b1, 1'b1, 8, 2, 16, base, 16), 17, 7, 16, 1);
    war_tame(16, 8, 1, 64'hf8);
    war_add("vluxseg2ei8.v, index", WAR_LSU, 32, 2, 64, indexed(1'b0, 1'b0, 8, 2, 8, base, 24), 8,
            8, 24, 1);
    war_tame(24, 8, 1, 64'hfc);
  endfunction

  // One operand reads a group that another operand of the same instruction
  // reads again at a later step
  function automatic void war_overlap_cases();
    /*verilator no_inline_task*/
    war_add("vwadd.wv, vs1 inside vs2", WAR_ALU, 32, 2, 64,
            op_vv("vwadd.wv", F6_VWADD_W, 8, 16, 20, 1'b1, F3_MVV), 8, 8, 20, 4);
    war_add("vnsrl.wv, vs1 inside vs2", WAR_ALU, 32, 2, 64, op_vv("vnsrl.wv", F6_VNSRL, 8, 16, 20),
            8, 4, 20, 4);
    war_add("vfwadd.wv, vs1 inside vs2", WAR_FMA, 32, 2, 64, fp_named_vv("vfwadd.w", 8, 16, 20),
            8, 8, 20, 4);
    war_add("vredsum.vs, vs1 in the last register of vs2", WAR_PERM, 64, 3, 64,
            perm_named("vredsum.vs", 8, 16, 23), 16, 7, 23, 1);
    war_add("vwredsumu.vs, vs1 in the last register of vs2", WAR_PERM, 16, 3, 256,
            perm_named("vwredsumu.vs", 8, 16, 23), 16, 7, 23, 1);
    war_add("vnclipu.wv, vs1 inside vs2", WAR_ALU, 16, 2, 128,
            op_vv("vnclipu.wv", F6_VNCLIPU, 8, 16, 20), 8, 4, 20, 4);
    war_add("vfwredusum.vs, vs1 in the last register of vs2", WAR_PERM, 32, 3, 128,
            perm_named("vfwredusum.vs", 8, 16, 23), 16, 7, 23, 1);
  endfunction

  // v0 as a data source and the mask at once, on the read paths of every unit
  function automatic void war_v0_cases();
    /*verilator no_inline_task*/
    bit [63:0] base = VA_DATA + 64'h4000;

    war_add("vsub.vv, v0 as vs1 and mask", WAR_ALU, 16, 3, 235,
            op_vv("vsub", F6_VSUB, 24, 8, 0, 1'b0), 8, 8, 0, 1);
    war_add("vfmacc.vv, v0 as vs1 and mask", WAR_FMA, 32, 3, 128,
            fp_named_vv("vfmacc", 8, 16, 0, 1'b0), 16, 8, 0, 1);
    war_add("vfdiv.vv, v0 as vs1 and mask", WAR_FDIV, 16, 3, 256,
            fp_named_vv("vfdiv", 8, 16, 0, 1'b0), -1, 0, 0, 1);
    war_add("vredsum.vs, v0 as vs2 and mask", WAR_PERM, 16, 3, 235,
            perm_named("vredsum.vs", 8, 0, 24, 0, 1'b0), 1, 7, 0, 1);
    war_add("vfredusum.vs, v0 as vs2 and mask", WAR_PERM, 32, 3, 128,
            perm_named("vfredusum.vs", 8, 0, 24, 0, 1'b0), 1, 7, 0, 1);
    war_add("vwredsum.vs, v0 as vs2 and mask of two groups", WAR_PERM, 8, 3, 400,
            perm_named("vwredsum.vs", 8, 0, 24, 0, 1'b0), 1, 7, 0, 1);
    war_add("vslideup.vx 3, v0 as vs2 and mask", WAR_PERM, 16, 3, 256,
            perm_named("vslideup.vx", 8, 0, 0, 64'd3, 1'b0), 8, 8, 0, 1);
    war_add("vslidedown.vx 3, v0 as vs2 and mask", WAR_PERM, 16, 3, 256,
            perm_named("vslidedown.vx", 8, 0, 0, 64'd3, 1'b0), 8, 8, 0, 1);
    war_add("vslide1down.vx, v0 as vs2 and mask", WAR_PERM, 64, 3, 64,
            perm_named("vslide1down.vx", 8, 0, 0, 64'd77, 1'b0), 8, 8, 0, 1);
    war_add("vrgather.vv, v0 as source and mask", WAR_PERM, 16, 3, 256,
            perm_named("vrgather.vv", 8, 0, 24, 0, 1'b0), 8, 8, 0, 1);
    war_tame(24, 16, 8, 64'd255);
    war_add("vrgather.vv, v0 as index and mask", WAR_PERM, 8, 3, 512,
            perm_named("vrgather.vv", 8, 16, 0, 0, 1'b0), 8, 8, 0, 1);
    war_add("vmsif.m, v0 as source and mask", WAR_PERM, 8, 3, 512,
            perm_named("vmsif.m", 8, 0, 0, 0, 1'b0), 8, 1, 0, 1);
    war_add("vsse64.v, v0 as data and mask", WAR_LSU, 64, 3, 64,
            strided(1'b1, 64, 1, 0, base, 64'd16, 1'b0), 1, 7, 0, 1);
    war_add("vsoxei8.v, v0 as data, index and mask", WAR_LSU, 8, 3, 512,
            indexed(1'b1, 1'b1, 8, 1, 0, base, 0, 1'b0), 1, 7, 0, 1);
  endfunction

  // ------------------------------------------------------------------
  // One round: the pace producer, the reader, and a younger writer of the
  // target in another unit. The pace producer leaves its register as it was
  // (a divide by one), and the writer flips every bit of the target, or
  // moves every index by 8.

  int war_rounds;

  task automatic war_round(war_case_t c);
    /*verilator no_inline_task*/
    int traps = env.traps;
    int reader_index;
    int writer_index;
    int target_code = war_code(c.target_regs);

    if (c.tame_reg >= 0) begin
      set_config(vlmax(c.tame_sew, war_code(c.tame_regs)), c.tame_sew, war_code(c.tame_regs));
      env.add(op_vx("vand", F6_VAND, c.tame_reg, c.tame_reg, c.tame_mask));
    end

    // A pace of other than 1, 2, 4 or 8 registers is split into aligned parts
    if (c.pace != WAR_PACE_NONE) begin
      int first = c.pace_reg;
      int left = c.pace_regs;
      while (left > 0) begin
        int size = 8;
        while (size > left || first % size != 0) size /= 2;
        set_config(vlmax(64, war_code(size)), 64, war_code(size));
        if (c.pace == WAR_PACE_FDIV) env.add(fp_named_vf("vfdiv", first, first, F64_ONE));
        else env.add(op_vx("vdivu", F6_VDIVU, first, first, 64'd1, 1'b1, F3_MVX));
        first += size;
        left -= size;
      end
    end

    set_config(c.avl, c.sew, c.code);
    reader_index = env.prog.size();
    env.add(c.reader);

    set_config(vlmax(c.target_sew, target_code), c.target_sew, target_code);
    writer_index = env.prog.size();
    if (c.tame_reg == c.target) env.add(op_vi("vadd", F6_VADD, c.target, c.target, 5'd8));
    else if (c.unit == WAR_ALU) env.add(op_vx("vmul", F6_VMUL, c.target, c.target, '1, 1'b1,
                                               F3_MVX));
    else env.add(op_vi("vxor", F6_VXOR, c.target, c.target, 5'h1f));

    if (c.again) begin
      set_config(c.avl, c.sew, c.code);
      env.add(c.reader);
    end

    add_check();
    env.note($sformatf("WAR case %0d: %s, %s at e%0d %s vl %0d, then %s", war_rounds, c.label,
                       c.reader.text, c.sew, lmul_name(c.code), c.avl,
                       env.prog[writer_index].text));
    run_program();

    if (env.traps != traps)
      env.fail($sformatf("WAR case %0d (%s) trapped, so it tests nothing", war_rounds, c.label));
    order_overlap(reader_index, writer_index);
    war_rounds++;
  endtask

  // +war_case=<n> runs case n of the table alone
  task automatic war_run();
    /*verilator no_inline_task*/
    int only = -1;
    void'($value$plusargs("war_case=%d", only));
    prologue();
    war_rounds = 0;
    foreach (war_cases[k]) begin
      if (only < 0 || only == k) war_round(war_cases[k]);
      else war_rounds++;
    end
    finish();
  endtask

  task automatic run_war_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "war_units": war_unit_cases();
      "war_perm": war_perm_cases();
      "war_mem": war_mem_cases();
      "war_overlap": war_overlap_cases();
      "war_v0_sources": war_v0_cases();
      default: found = 1'b0;
    endcase
    if (found) war_run();
  endtask
