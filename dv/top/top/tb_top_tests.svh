// Test programs of tb_top, included in its module body

  // ------------------------------------------------------------------
  // Helpers

  int gen_sew = 64;
  int gen_lmul = 8;

  // LMUL in eighths of a register
  function automatic int lmul_eighths(int code);
    /*verilator no_inline_task*/
    case (code)
      5: return 1;
      6: return 2;
      7: return 4;
      0: return 8;
      1: return 16;
      2: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int vlmax(int sew, int code);
    /*verilator no_inline_task*/
    return VLEN * lmul_eighths(code) / 8 / sew;
  endfunction

  function automatic bit legal_config(int sew, int code);
    /*verilator no_inline_task*/
    return code != 4 && sew <= 8 * lmul_eighths(code);
  endfunction

  function automatic void set_config(int avl, int sew, int code, bit ta = 1'b0, bit ma = 1'b0);
    /*verilator no_inline_task*/
    gen_sew = sew;
    gen_lmul = code;
    env.add(vset(avl, sew, code, ta, ma));
  endfunction

  // A register aligned to the current group size, from a small pool so
  // that registers are reused densely
  function automatic int pick_reg(int eighths_factor = 8);
    /*verilator no_inline_task*/
    int group = lmul_eighths(gen_lmul) * eighths_factor / 64;
    int pool[$] = '{1, 2, 3, 4, 5, 8, 9, 12, 16, 17, 24, 30};
    int reg_number;
    if (group < 1) group = 1;
    reg_number = env.rng.pick(pool);
    reg_number = (reg_number / group) * group;
    if (reg_number == 0 && env.rng.chance(70)) reg_number = group >= 32 ? 0 : group;
    return reg_number;
  endfunction

  typedef struct {
    string    name;
    bit [5:0] funct6;
    bit [2:0] forms;
    bit       wide;
  } alu_op_t;

  // forms: bit 0 vv, bit 1 vx, bit 2 vi
  alu_op_t alu_ops[$] = '{
    '{"vadd", F6_VADD, 3'b111, 1'b0}, '{"vsub", F6_VSUB, 3'b011, 1'b0},
    '{"vrsub", F6_VRSUB, 3'b110, 1'b0}, '{"vminu", F6_VMINU, 3'b011, 1'b0},
    '{"vmin", F6_VMIN, 3'b011, 1'b0}, '{"vmaxu", F6_VMAXU, 3'b011, 1'b0},
    '{"vmax", F6_VMAX, 3'b011, 1'b0}, '{"vand", F6_VAND, 3'b111, 1'b0},
    '{"vor", F6_VOR, 3'b111, 1'b0}, '{"vxor", F6_VXOR, 3'b111, 1'b0},
    '{"vsll", F6_VSLL, 3'b111, 1'b0}, '{"vsrl", F6_VSRL, 3'b111, 1'b0},
    '{"vsra", F6_VSRA, 3'b111, 1'b0}, '{"vmseq", F6_VMSEQ, 3'b111, 1'b0},
    '{"vmsne", F6_VMSNE, 3'b111, 1'b0}, '{"vmsltu", F6_VMSLTU, 3'b011, 1'b0},
    '{"vmslt", F6_VMSLT, 3'b011, 1'b0}, '{"vmsleu", F6_VMSLEU, 3'b111, 1'b0},
    '{"vmsle", F6_VMSLE, 3'b111, 1'b0}, '{"vmsgtu", F6_VMSGTU, 3'b110, 1'b0},
    '{"vmsgt", F6_VMSGT, 3'b110, 1'b0}, '{"vnsrl", F6_VNSRL, 3'b111, 1'b1},
    '{"vnsra", F6_VNSRA, 3'b111, 1'b1}
  };

  function automatic bit [63:0] random_scalar();
    /*verilator no_inline_task*/
    case (env.rng.range(0, 5))
      0: return 64'd0;
      1: return '1;
      2: return 64'(env.rng.range(0, 70));
      3: return {32'h8000_0000, env.rng.next()};
      default: return env.rng.next64();
    endcase
  endfunction

  // One random integer instruction of the main path at the current vtype
  function automatic prog_item_t random_alu();
    /*verilator no_inline_task*/
    int kind = env.rng.range(0, 99);
    bit vm = !env.rng.chance(30);
    int vd = pick_reg();
    int vs2 = pick_reg();
    int vs1 = pick_reg();
    if (!vm && vd == 0) vd = pick_reg();

    if (kind < 55) begin
      alu_op_t op = alu_ops[env.rng.range(0, alu_ops.size() - 1)];
      int form;
      if (op.wide) vs2 = pick_reg(16);
      do form = env.rng.range(0, 2); while (!op.forms[form]);
      case (form)
        0: return op_vv(op.name, op.funct6, vd, vs2, vs1, vm);
        1: return op_vx(op.name, op.funct6, vd, vs2, random_scalar(), vm);
        default: return op_vi(op.name, op.funct6, vd, vs2, 5'(env.rng.next()), vm);
      endcase
    end else if (kind < 62) begin
      // vmerge needs v0.t, vmv.v.* is the unmasked form
      case (env.rng.range(0, 5))
        0: return op_vv("vmerge.vvm", F6_VMERGE, vd == 0 ? 1 : vd, vs2, vs1, 1'b0);
        1: return op_vx("vmerge.vxm", F6_VMERGE, vd == 0 ? 1 : vd, vs2, random_scalar(), 1'b0);
        2: return op_vi("vmerge.vim", F6_VMERGE, vd == 0 ? 1 : vd, vs2, 5'(env.rng.next()), 1'b0);
        3: return vmv_vv(vd, vs1);
        4: return vmv_vx(vd, random_scalar());
        default: return vmv_vi(vd, 5'(env.rng.next()));
      endcase
    end else if (kind < 72) begin
      // Carry and borrow
      case (env.rng.range(0, 6))
        0: return op_vv("vadc.vvm", F6_VADC, vd == 0 ? 1 : vd, vs2, vs1, 1'b0);
        1: return op_vx("vadc.vxm", F6_VADC, vd == 0 ? 1 : vd, vs2, random_scalar(), 1'b0);
        2: return op_vi("vadc.vim", F6_VADC, vd == 0 ? 1 : vd, vs2, 5'(env.rng.next()), 1'b0);
        3: return op_vv("vsbc.vvm", F6_VSBC, vd == 0 ? 1 : vd, vs2, vs1, 1'b0);
        4: return op_vv("vmadc.vvm", F6_VMADC, vd, vs2, vs1, env.rng.chance(50));
        5: return op_vx("vmadc.vxm", F6_VMADC, vd, vs2, random_scalar(), env.rng.chance(50));
        default: return op_vv("vmsbc.vvm", F6_VMSBC, vd, vs2, vs1, env.rng.chance(50));
      endcase
    end else if (kind < 87) begin
      // Widening
      string   names[8] = '{"vwaddu", "vwadd", "vwsubu", "vwsub", "vwaddu.w", "vwadd.w",
                            "vwsubu.w", "vwsub.w"};
      int      which = env.rng.range(0, 7);
      bit [5:0] funct6 = F6_VWADDU + 6'(which);
      vd = pick_reg(16);
      if (which >= 4) vs2 = pick_reg(16);
      if (env.rng.chance(50)) return op_vv(names[which], funct6, vd, vs2, vs1, vm, F3_MVV);
      return op_vx(names[which], funct6, vd, vs2, random_scalar(), vm, F3_MVX);
    end else if (kind < 95) begin
      int divs[3] = '{2, 4, 8};
      return vext(env.rng.chance(50), divs[env.rng.range(0, 2)], vd, vs2, vm);
    end else begin
      int nrs[4] = '{1, 2, 4, 8};
      int nr = nrs[env.rng.range(0, 3)];
      return vmvnr((pick_reg() / nr) * nr, (pick_reg() / nr) * nr, nr);
    end
  endfunction

  // Addresses from a few hot spots, so loads and stores overlap often
  bit [63:0] hot_bases[$];

  function automatic void make_hot_bases(bit faults);
    /*verilator no_inline_task*/
    hot_bases.delete();
    for (int k = 0; k < 6; k++)
      hot_bases.push_back(VA_DATA + 64'(env.rng.range(0, 3) * 4096 + env.rng.range(0, 63) * 64));
    hot_bases.push_back(VA_DATA + 64'(4096 - 128));
    hot_bases.push_back(VA_DATA + 64'(2 * 4096 - 40));
    hot_bases.push_back(VA_HUGE + 64'(HUGE_BYTES - 256));
    hot_bases.push_back(VA_HUGE + 64'(4096 - 64));
    hot_bases.push_back(VA_ALIAS + 64'(128));
    if (faults) begin
      hot_bases.push_back(VA_HOLE + 64'(4096 - 96));
      hot_bases.push_back(VA_HOLE + 64'(2 * 4096 + 256));
      hot_bases.push_back(VA_HOLE + 64'(3 * 4096 - 8));
    end
  endfunction

  // Alias page and fault pages of the random streams
  function automatic void random_map(bit faults);
    /*verilator no_inline_task*/
    env.map(VA_ALIAS, PA_DATA + 48'(2 * 4096));
    if (faults) begin
      env.map(VA_HOLE, PA_DATA + 48'(5 * 4096));
      env.map(VA_HOLE + 64'(2 * 4096), PA_DATA + 48'(6 * 4096), 1'b0, TLB_ACCESS_FAULT);
    end
  endfunction

  function automatic prog_item_t random_mem(int eew_choice = 0);
    /*verilator no_inline_task*/
    int      eews[4] = '{8, 16, 32, 64};
    int      eew = eew_choice != 0 ? eew_choice : eews[env.rng.range(0, 3)];
    bit      vm = !env.rng.chance(25);
    bit [63:0] base = hot_bases[env.rng.range(0, hot_bases.size() - 1)];
    int      kind = env.rng.range(0, 99);
    int      vd;
    int      emul = lmul_eighths(gen_lmul) * eew / gen_sew;
    int      group = emul / 8;
    if (group < 1) group = 1;
    vd = (pick_reg() / group) * group;
    if (!vm && vd == 0) vd = group;
    if (env.rng.chance(5)) base += 64'(env.rng.range(1, 7));
    else base = base & ~64'(eew / 8 - 1);

    if (kind < 40) return vload(eew, vd, base, vm);
    if (kind < 75) return vstore(eew, vd, base, vm);
    if (kind < 80) return vload(eew, vd, base, vm, LUMOP_FF);
    if (kind < 85) return vlm(pick_reg(), base);
    if (kind < 90) return vsm(pick_reg(), base);
    begin
      int nrs[4] = '{1, 2, 4, 8};
      int nr = nrs[env.rng.range(0, 3)];
      int reg_number = (env.rng.range(0, 31) / nr) * nr;
      if (kind < 95) return vl_whole(nr, eew, reg_number, base);
      return vs_whole(nr, reg_number, base);
    end
  endfunction

  function automatic void random_vset();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    int sew;
    int code;
    int avl;
    do begin
      sew = sews[env.rng.range(0, 3)];
      code = codes[env.rng.range(0, 6)];
    end while (!legal_config(sew, code) && !env.rng.chance(5));
    case (env.rng.range(0, 4))
      0: avl = 0;
      1: avl = env.rng.range(1, 8);
      2: avl = 1000;
      default: avl = env.rng.range(0, vlmax(sew, code) + 4);
    endcase
    set_config(avl, sew, code, env.rng.chance(50), env.rng.chance(50));
  endfunction

  function automatic void random_csr();
    /*verilator no_inline_task*/
    case (env.rng.range(0, 7))
      0: env.add(csrr(env.csr_list[env.rng.range(0, 6)]));
      1: env.add(csrwi(CSR_VXRM, 5'(env.rng.range(0, 3))));
      2: env.add(csrwi(CSR_VXSAT, 5'(env.rng.range(0, 1))));
      3: env.add(csr_op(3'd2, X_T0, CSR_VCSR, X_A0, 64'(env.rng.range(0, 7))));
      4: env.add(csr_op(3'd7, X_T0, CSR_VCSR, 5'(env.rng.range(0, 7))));
      5: env.add(csrwi(CSR_VSTART, 5'(env.rng.range(0, 12))));
      6: env.add(csr_op(3'd1, X_T0, CSR_VL, X_A0, 64'd3));
      default: env.add(csrr(CSR_VTYPE));
    endcase
  endfunction

  // Illegal draws of the random streams (0 for none). vmul is only illegal
  // while the multiply unit is missing.
  localparam int ILLEGAL_VMUL = 1;
  localparam int ILLEGAL_RESERVED = 2;

  // An encoding that stays illegal whatever units are built: a funct6 that
  // V 1.0 leaves unused in OPIVV, OPMVV or OPFVV, or an FP operation at
  // SEW 8 other than the Zvfh conversions. The FP kind switches to SEW 8
  // first, so the stream goes on at SEW 8 after it. The unused funct6 are
  // also clear of Zvbb, Zvbc and Zvfbfwma.
  function automatic void add_reserved();
    /*verilator no_inline_task*/
    int opi_free[$] = '{6'b001000, 6'b001101, 6'b100100, 6'b100110, 6'b111001};
    int opm_free[$] = '{6'b010001, 6'b010011, 6'b010101, 6'b010110};
    int opf_free[$] = '{6'b001011, 6'b001100, 6'b010101, 6'b011010, 6'b100010};
    int vd = pick_reg();
    int vs2 = pick_reg();
    int vs1 = pick_reg();
    bit vm = !env.rng.chance(20);
    case (env.rng.range(0, 3))
      0: env.add(op_vv("reserved.opivv", 6'(env.rng.pick(opi_free)), vd, vs2, vs1, vm, F3_IVV));
      1: env.add(op_vv("reserved.opmvv", 6'(env.rng.pick(opm_free)), vd, vs2, vs1, vm, F3_MVV));
      2: env.add(op_vv("reserved.opfvv", 6'(env.rng.pick(opf_free)), vd, vs2, vs1, vm, F3_FVV));
      default: begin
        int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
        set_config(env.rng.range(1, 64), 8, codes[env.rng.range(0, 6)]);
        vd = pick_reg();
        vs2 = pick_reg();
        vs1 = pick_reg();
        case (env.rng.range(0, 4))
          0: env.add(op_vv("vfadd.e8", 6'b000000, vd, vs2, vs1, vm, F3_FVV));
          1: env.add(op_vx("vfmul.e8", 6'b100100, vd, vs2, 64'hffff_ffff_ffff_ff38, vm, F3_FVF));
          2: env.add(op_vv("vfsgnj.e8", 6'b001000, vd, vs2, vs1, vm, F3_FVV));
          3: env.add(op_vv("vfmacc.e8", 6'b101100, vd, vs2, vs1, vm, F3_FVV));
          default: env.add(op_vv("vfwcvt.f.f.v.e8", 6'b010010, pick_reg(16), vs2, 12, vm, F3_FVV));
        endcase
      end
    endcase
  endfunction

  // Random stream with dense register and address reuse. With units set,
  // multiply, divide and fixed-point instructions join the ALU draws; the
  // extra draw is made only then, so older tests keep their streams.
  function automatic void random_stream(int count, bit faults, int illegal, bit units = 1'b0);
    /*verilator no_inline_task*/
    make_hot_bases(faults);
    set_config(env.rng.range(1, 64), 64, 3);
    for (int k = 0; k < count; k++) begin
      int kind = env.rng.range(0, 99);
      if (kind < 7) random_vset();
      else if (kind < 60) begin
        if (units && env.rng.chance(45)) random_unit_op();
        else env.add(random_alu());
      end
      else if (kind < 88) env.add(random_mem());
      else if (kind < 93) random_csr();
      else if (kind < 96 && illegal == ILLEGAL_VMUL)
        env.add(op_vv("vmul", F6_VMUL, pick_reg(), pick_reg(), pick_reg(), 1'b1, F3_MVV));
      else if (kind < 96 && illegal == ILLEGAL_RESERVED) add_reserved();
      else env.add(random_alu());
    end
  endfunction

  function automatic void prologue();
    /*verilator no_inline_task*/
    env.add_register_init();
    set_config(16, 64, 0);
  endfunction

  task automatic finish();
    /*verilator no_inline_task*/
    env.add_final_dump();
    run_program();
    if (u_mem.leftover() != "")
      env.fail($sformatf("AXI transactions left at the end: %s", u_mem.leftover()));
    if (!idle) env.fail("idle_o low at the end of the test");
  endtask

  // Long runs (+cycles=<n>): a random test closes its stream with a register
  // dump and compare and draws a new one until n cycles have passed. Without
  // the plusarg it runs its single stream as before.
  task automatic another_round(output bit more);
    /*verilator no_inline_task*/
    longint target;
    more = 1'b0;
    if (!$value$plusargs("cycles=%d", target)) return;
    env.add_final_dump();
    run_program();
    more = !env.failed && env.cycle < target;
  endtask

  // Bandwidth and latency runs use a fixed 40-cycle memory and no stalls
  function automatic void quiet_world();
    /*verilator no_inline_task*/
    env.issue_gap_pct = 0;
    env.resp_stall_pct = 0;
    env.tlb_lat_min = 1;
    env.tlb_lat_max = 1;
    env.tlb_ready_pct = 100;
    env.mem_lat_min = 40;
    env.mem_lat_max = 40;
    env.ar_ready_pct = 100;
    env.aw_ready_pct = 100;
    env.w_ready_pct = 100;
    env.r_gap_pct = 0;
    env.b_gap_pct = 0;
  endfunction

  // ------------------------------------------------------------------
  // Directed tests

  task automatic test_smoke();
    /*verilator no_inline_task*/
    prologue();
    set_config(16, 32, 0);
    env.add(op_vv("vadd", F6_VADD, 1, 2, 3));
    env.add(vload(32, 4, VA_DATA));
    env.add(op_vv("vadd", F6_VADD, 5, 4, 1));
    env.add(vstore(32, 5, VA_DATA + 64'h100));
    env.add(vload(32, 6, VA_DATA + 64'h100));
    finish();
  endtask

  // vset* over every SEW and LMUL code, AVL edges and the x0 forms
  task automatic test_vset();
    /*verilator no_inline_task*/
    int sews[5] = '{8, 16, 32, 64, 128};
    prologue();
    for (int s = 0; s < 5; s++) begin
      for (int code = 0; code < 8; code++) begin
        int max = sews[s] <= 64 && code != 4 ? vlmax(sews[s], code) : 1;
        int avls[5] = '{0, 1, max - 1, max, max + 1};
        foreach (avls[k]) begin
          env.add(vsetvli(X_T0, X_A0, 64'(avls[k] < 0 ? 0 : avls[k]),
                          {3'b000, 1'(k), 1'(k >> 1), 3'(s), 3'(code)}));
          env.add(csrr(CSR_VL));
        end
        env.add(csrr(CSR_VTYPE));
        env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
      end
    end

    // x0 forms: rd!=x0 asks for VLMAX, rd=x0 keeps vl, VLMAX change sets vill
    env.add(vset(5, 32, 0));
    env.add(vsetvli(X_T0, 5'd0, 64'd3, vtypei(32, 0)));
    env.add(vsetvli(5'd0, 5'd0, 64'd3, vtypei(32, 0)));
    env.add(vset(5, 32, 0));
    env.add(vsetvli(5'd0, 5'd0, 64'd3, vtypei(64, 1)));
    env.add(vsetvli(5'd0, 5'd0, 64'd3, vtypei(16, 0)));
    env.add(csrr(CSR_VTYPE));
    env.add(vset(5, 32, 0));
    env.add(vsetvli(5'd0, X_A0, 64'd7, vtypei(8, 0)));

    // vsetivli and vsetvl, with reserved vtype bits
    env.add(vsetivli(X_T0, 5'd31, 10'(vtypei(8, 5))));
    env.add(vsetivli(X_T0, 5'd0, 10'(vtypei(16, 3))));
    env.add(vsetivli(X_T0, 5'd17, 10'(vtypei(64, 3, 1'b1, 1'b1))));
    env.add(vsetvl(X_T0, X_A0, 64'd33, 64'(vtypei(16, 1))));
    env.add(vsetvl(X_T0, X_A0, 64'd33, 64'h100 | 64'(vtypei(16, 1))));
    env.add(vsetvl(X_T0, X_A0, 64'd33, 64'h8000_0000_0000_0000 | 64'(vtypei(16, 1))));
    env.add(vsetvl(X_T0, X_A0, 64'd9, 64'(vtypei(8, 4))));
    env.add(vsetvl(X_T0, 5'd0, 64'd9, 64'(vtypei(8, 2))));
    env.add(vsetvl(X_T0, X_A0, 64'hffff_ffff_ffff_ffff, 64'(vtypei(64, 3))));
    env.add(csrr(CSR_VTYPE));

    // Whole-register accesses stay legal with vill set
    env.add(vsetvl(X_T0, X_A0, 64'd1, 64'(vtypei(8, 4))));
    env.add(vl_whole(2, 16, 2, VA_DATA + 64'h200));
    env.add(vs_whole(1, 3, VA_DATA + 64'h400));
    env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
    set_config(8, 64, 0);
    finish();
  endtask

  task automatic test_csr();
    /*verilator no_inline_task*/
    prologue();
    foreach (env.csr_list[k]) env.add(csrr(env.csr_list[k]));
    env.add(csrwi(CSR_VXRM, 5'd3));
    env.add(csrr(CSR_VCSR));
    env.add(csrw(CSR_VCSR, 64'hffff_ffff_ffff_fffa));
    env.add(csrr(CSR_VXRM));
    env.add(csrr(CSR_VXSAT));
    env.add(csr_op(3'd3, X_T0, CSR_VCSR, X_A0, 64'd1));
    env.add(csr_op(3'd6, X_T0, CSR_VXSAT, 5'd1));
    env.add(csr_op(3'd7, X_T0, CSR_VCSR, 5'd4));
    env.add(csr_op(3'd1, X_T0, CSR_VXRM, X_A0, 64'hff));
    env.add(csrr(CSR_VCSR));
    env.add(csrw(CSR_VSTART, 64'hffff_ffff_ffff_fe05));
    env.add(csrr(CSR_VSTART));
    env.add(csr_op(3'd2, X_T0, CSR_VSTART, X_A0, 64'h10));
    env.add(csr_op(3'd7, X_T0, CSR_VSTART, 5'h1f));
    env.add(csrr(CSR_VSTART));

    // Read-only CSRs: a write traps, a set or clear of nothing reads
    env.add(csrw(CSR_VL, 64'd3));
    env.add(csrw(CSR_VTYPE, 64'd0));
    env.add(csrwi(CSR_VLENB, 5'd1));
    env.add(csr_op(3'd2, X_T0, CSR_VL, 5'd0));
    env.add(csr_op(3'd6, X_T0, CSR_VTYPE, 5'd0));
    env.add(csr_op(3'd7, X_T0, CSR_VLENB, 5'd0));
    env.add(csr_op(3'd6, X_T0, CSR_VL, 5'd1));
    env.add(csr_op(3'd3, X_T0, CSR_VLENB, X_A0, 64'd0));

    // vstart not zero makes arithmetic illegal; the handler leaves it set
    env.trap_policy = TRAP_SKIP;
    env.add(csrwi(CSR_VSTART, 5'd2));
    env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
    env.add(csrr(CSR_VSTART));
    env.add(vload(64, 8, VA_DATA));
    env.add(csrr(CSR_VSTART));
    finish();
  endtask

  // Every main-path integer instruction at every legal SEW and LMUL
  task automatic test_ialu();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    prologue();
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        int max;
        if (!legal_config(sews[s], codes[c])) continue;
        max = vlmax(sews[s], codes[c]);
        set_config(env.rng.chance(30) ? max : env.rng.range(1, max), sews[s], codes[c],
                   env.rng.chance(50), env.rng.chance(50));

        // Each table entry in every form, masked and unmasked
        foreach (alu_ops[k]) begin
          for (int form = 0; form < 3; form++) begin
            int vd = pick_reg();
            int vs2 = alu_ops[k].wide ? pick_reg(16) : pick_reg();
            int vs1 = pick_reg();
            bit vm = env.rng.chance(50);
            if (!alu_ops[k].forms[form]) continue;
            if (!vm && vd == 0) vd = 1 << (codes[c] < 4 ? codes[c] : 0);
            case (form)
              0: env.add(op_vv(alu_ops[k].name, alu_ops[k].funct6, vd, vs2, vs1, vm));
              1: env.add(op_vx(alu_ops[k].name, alu_ops[k].funct6, vd, vs2, random_scalar(), vm));
              default: env.add(op_vi(alu_ops[k].name, alu_ops[k].funct6, vd, vs2,
                                     5'(env.rng.next()), vm));
            endcase
          end
        end
        repeat (16) env.add(random_alu());
      end
    end
    finish();
  endtask

  // Unit-stride loads and stores at every EEW, masked, mask and whole-register forms
  task automatic test_ldst();
    /*verilator no_inline_task*/
    int eews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    prologue();
    make_hot_bases(1'b0);
    random_map(1'b0);
    foreach (eews[s]) begin
      foreach (codes[c]) begin
        if (!legal_config(eews[s], codes[c])) continue;
        set_config(env.rng.chance(50) ? vlmax(eews[s], codes[c]) :
                   env.rng.range(1, vlmax(eews[s], codes[c])), eews[s], codes[c]);
        foreach (eews[e]) begin
          bit [63:0] base = VA_DATA + 64'(env.rng.range(0, 7) * 4096 + env.rng.range(0, 511) * 8);
          int emul = lmul_eighths(codes[c]) * eews[e] / eews[s];
          int group = emul < 8 ? 1 : emul / 8;
          int vd = (pick_reg() / group) * group;
          if (vd == 0) vd = group;
          env.add(vload(eews[e], vd, base, 1'b1));
          env.add(vstore(eews[e], vd, base + 64'h1000, 1'b1));
          env.add(vload(eews[e], vd, base + 64'h2000, 1'b0));
          env.add(vstore(eews[e], vd, base + 64'h3000, 1'b0));
        end
        env.add(vlm(pick_reg(), VA_DATA + 64'(env.rng.range(0, 4095))));
        env.add(vsm(pick_reg(), VA_DATA + 64'h5000 + 64'(env.rng.range(0, 4095))));
      end
    end
    foreach (eews[e]) begin
      env.add(vl_whole(1, eews[e], 7, VA_DATA + 64'h700));
      env.add(vl_whole(2, eews[e], 10, VA_DATA + 64'hff0 - 64'(eews[e])));
      env.add(vl_whole(4, eews[e], 12, VA_HUGE + 64'h20));
      env.add(vl_whole(8, eews[e], 16, VA_DATA + 64'h3000));
    end
    env.add(vs_whole(1, 7, VA_DATA + 64'h6000));
    env.add(vs_whole(2, 10, VA_DATA + 64'h6fe0));
    env.add(vs_whole(4, 12, VA_HUGE + 64'h1f00));
    env.add(vs_whole(8, 16, VA_DATA + 64'h7100));
    repeat (60) env.add(random_mem());
    finish();
  endtask

  // Fault-only-first at element 0, at element 5, and with vstart 3
  task automatic test_ff();
    /*verilator no_inline_task*/
    bit [63:0] edge_page = VA_HOLE + 64'h1000;
    prologue();
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    set_config(8, 64, 0);
    env.add(vload(64, 8, edge_page, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    env.add(vload(64, 8, edge_page - 64'd40, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    env.add(op_vi("vadd", F6_VADD, 9, 8, 5'd1));
    set_config(8, 64, 0);
    env.add(csrwi(CSR_VSTART, 5'd3));
    env.add(vload(64, 8, edge_page - 64'd24, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    env.add(csrr(CSR_VSTART));
    set_config(8, 64, 0);
    env.add(csrwi(CSR_VSTART, 5'd3));
    env.add(vload(64, 8, edge_page - 64'd40, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));

    // Masked: inactive elements on the missing page do not trim
    set_config(16, 32, 0);
    env.add(vload(32, 8, edge_page - 64'd20, 1'b0, LUMOP_FF));
    env.add(csrr(CSR_VL));
    set_config(16, 8, 0);
    env.add(vload(8, 8, edge_page - 64'd1, 1'b1, LUMOP_FF));
    env.add(vload(16, 8, edge_page - 64'd5, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    finish();
  endtask

  // vl 0 and vstart at or above vl, masked, mask-undisturbed
  task automatic test_vl0();
    /*verilator no_inline_task*/
    prologue();
    set_config(0, 32, 1, 1'b0, 1'b0);
    env.add(op_vv("vadd", F6_VADD, 8, 16, 24, 1'b0));
    env.add(op_vi("vmseq", F6_VMSEQ, 4, 16, 5'd3, 1'b0));
    env.add(vload(32, 8, VA_HOLE + 64'h40, 1'b0));
    env.add(vstore(32, 8, VA_HOLE + 64'h40, 1'b0));
    env.add(vload(32, 8, VA_HOLE + 64'h40, 1'b1));
    env.add(vstore(32, 8, VA_HOLE + 64'h40, 1'b1));
    env.add(vload(32, 8, VA_HOLE + 64'h40, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    set_config(4, 32, 1, 1'b0, 1'b0);
    env.add(csrwi(CSR_VSTART, 5'd4));
    env.add(vload(32, 8, VA_HOLE + 64'h40, 1'b0));
    env.add(csrr(CSR_VSTART));
    env.add(csrwi(CSR_VSTART, 5'd9));
    env.add(vstore(32, 8, VA_HOLE + 64'h40, 1'b0));
    env.add(csrr(CSR_VSTART));
    env.add(csrwi(CSR_VSTART, 5'd4));
    env.add(vstore(32, 8, VA_HOLE + 64'h40, 1'b1));
    env.add(csrwi(CSR_VSTART, 5'd7));
    env.add(vload(32, 8, VA_HOLE + 64'h40, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    env.add(csrwi(CSR_VSTART, 5'd4));
    env.add(vlm(8, VA_HOLE));
    env.add(csrr(CSR_VSTART));
    finish();
  endtask

  // Page faults at the first, a middle and the last element of 4 KiB and
  // 2 MiB pages, retried after the handler maps the page
  task automatic test_page_fault();
    /*verilator no_inline_task*/
    bit [63:0] small_next = VA_HOLE + 64'h1000;
    bit [63:0] huge_next = VA_HUGE + 64'(HUGE_BYTES);
    int        offsets[3];
    prologue();
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    env.trap_policy = TRAP_RETRY;
    env.fix_vpn.push_back(small_next[63:12]);
    env.fix_page.push_back('{ppn: 36'(PA_DATA[47:12] + 9), huge: 1'b0, status: TLB_OK});
    env.fix_vpn.push_back(huge_next[63:12]);
    env.fix_page.push_back('{ppn: 36'(PA_DATA[47:12] + 10), huge: 1'b0, status: TLB_OK});
    set_config(32, 32, 1);

    // Fault at element 0, 13 and 31 of 32
    offsets = '{0, 13 * 4, 31 * 4};
    foreach (offsets[k]) begin
      env.add(vload(32, 8, small_next - 64'(offsets[k])));
      env.add(csrr(CSR_VSTART));
      env.add(unmap_item(small_next));
      env.add(vstore(32, 16, small_next - 64'(offsets[k]) + 64'h200, 1'b1));
      env.add(unmap_item(small_next));
    end
    foreach (offsets[k]) begin
      env.add(vload(32, 8, huge_next - 64'(offsets[k]), 1'b0));
      env.add(unmap_item(huge_next));
      env.add(vstore(32, 16, huge_next - 64'(offsets[k]) + 64'h200));
      env.add(unmap_item(huge_next));
    end

    // Access faults are not fixed, so the handler skips them
    env.map(VA_HOLE + 64'h2000, PA_DATA + 48'hb000, 1'b0, TLB_ACCESS_FAULT);
    env.add(vload(32, 8, VA_HOLE + 64'h2000 - 64'd8));
    env.add(vstore(32, 8, VA_HOLE + 64'h2000 - 64'd8));
    finish();
  endtask

  // Access faults, misaligned elements and faults without a fix
  task automatic test_misaligned();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    set_config(16, 64, 0);
    env.add(vload(32, 8, VA_DATA + 64'h102));
    env.add(vstore(64, 8, VA_DATA + 64'h104));
    env.add(vload(16, 8, VA_DATA + 64'h101, 1'b0));
    env.add(vload(64, 8, VA_HOLE + 64'h1000 + 64'h3));
    env.add(vload(8, 8, VA_DATA + 64'h103));
    env.add(vload(64, 8, VA_HOLE + 64'h2000 - 64'h20));
    env.add(vstore(64, 8, VA_HOLE + 64'h2000 + 64'h8));
    env.add(vload(64, 8, VA_HOLE + 64'h2004, 1'b1, LUMOP_FF));
    env.add(vload(64, 8, VA_HOLE + 64'h2000 - 64'h10, 1'b1, LUMOP_FF));
    env.add(csrr(CSR_VL));
    env.add(vs_whole(2, 8, VA_DATA + 64'h1003));
    finish();
  endtask

  // Masked loads with a misaligned base, on mapped, faulting and missing pages
  task automatic test_masked_misaligned();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    set_config(32, 8, 7);
    env.add(vload(32, 4, VA_DATA + 64'h2, 1'b0));
    env.add(vload(32, 4, VA_HOLE + 64'h2ffa, 1'b0));
    env.add(vload(32, 4, VA_HOLE + 64'h1ffa, 1'b0));
    env.add(vstore(32, 4, VA_HOLE + 64'h2ffa, 1'b0));
    set_config(16, 64, 0);
    env.add(vload(64, 4, VA_HOLE + 64'h2ffc, 1'b0));
    finish();
  endtask

  // Whole-register moves onto their own source
  task automatic test_vmvnr_self();
    /*verilator no_inline_task*/
    prologue();
    set_config(8, 32, 0);
    env.add(vmvnr(3, 3, 1));
    env.add(vmvnr(2, 2, 2));
    env.add(vmvnr(4, 4, 4));
    env.add(vmvnr(8, 8, 8));
    env.add(vmvnr(0, 0, 8));
    env.add(op_vv("vadd", F6_VADD, 16, 8, 0));
    finish();
  endtask

  // R1: two producers of one register around a reader, LMUL 1 and 8
  task automatic test_r1();
    /*verilator no_inline_task*/
    int codes[2] = '{0, 3};
    prologue();
    foreach (codes[c]) begin
      int g = codes[c] == 3 ? 8 : 1;
      set_config(vlmax(64, codes[c]), 64, codes[c]);
      env.add(vload(64, 2 * g, VA_DATA + 64'h800));
      env.add(op_vv("vadd", F6_VADD, g, g, 2 * g));
      env.add(op_vv("vadd", F6_VADD, 3 * g, g, 2 * g));
      env.add(op_vv("vadd", F6_VADD, g, g, 2 * g));
      env.add(vstore(64, g, VA_DATA + 64'h1800));
      repeat (12) begin
        env.add(op_vx("vadd", F6_VADD, g, g, random_scalar()));
        if (env.rng.chance(50)) env.add(op_vv("vxor", F6_VXOR, 3 * g, g, 3 * g));
      end
      env.add(vstore(64, g, VA_DATA + 64'h2800));
    end
    finish();
  endtask

  // R2: a short write behind a slow producer of the same group
  task automatic test_r2();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 150;
    env.mem_lat_max = 200;
    set_config(64, 64, 3);
    env.add(vload(64, 8, VA_DATA + 64'h1000));
    set_config(4, 64, 3);
    env.add(op_vi("vadd", F6_VADD, 8, 8, 5'd1));
    set_config(64, 64, 3);
    env.add(vstore(64, 8, VA_DATA + 64'h4000));
    env.add(vload(64, 16, VA_DATA + 64'h2000));
    set_config(0, 64, 3);
    env.add(op_vi("vadd", F6_VADD, 16, 16, 5'd1));
    set_config(64, 64, 3);
    env.add(vstore(64, 16, VA_DATA + 64'h5000));
    finish();
  endtask

  // R3: a store to the bytes of an older load still waiting for data
  task automatic test_r3();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 100;
    env.mem_lat_max = 200;
    set_config(64, 64, 3);
    for (int k = 0; k < 4; k++) begin
      bit [63:0] base = VA_DATA + 64'(k * 4096 + 64 * env.rng.range(0, 16));
      env.add(vload(64, 8, base));
      env.add(vstore(64, 24, base));
      env.add(vload(64, 16, base + 64'h40));
      env.add(vstore(64, 8, base + 64'h80));
      env.add(vload(8, 0, base + 64'h20, 1'b1, LUMOP_MASK));
    end
    finish();
  endtask

  // R4: a masked reader of v0 and then a writer of v0, as an ALU op and as a load
  task automatic test_r4();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 60;
    env.mem_lat_max = 150;
    set_config(64, 64, 3);
    env.add(vload(64, 16, VA_DATA + 64'h3000));
    env.add(op_vv("vadd", F6_VADD, 8, 8, 16, 1'b0));
    env.add(op_vx("vmseq", F6_VMSEQ, 0, 24, 64'd5));
    env.add(vstore(64, 8, VA_DATA + 64'h5000));
    env.add(vload(64, 8, VA_DATA + 64'h6000, 1'b0));
    env.add(op_vi("vmsne", F6_VMSNE, 0, 16, 5'd0));
    env.add(vstore(64, 8, VA_DATA + 64'h7000, 1'b0));
    set_config(512, 8, 3);
    env.add(vload(8, 8, VA_DATA + 64'h1000, 1'b0));
    env.add(op_vi("vmsleu", F6_VMSLEU, 0, 24, 5'd9));
    env.add(vstore(8, 8, VA_DATA + 64'h2000, 1'b0));
    finish();
  endtask

  // R5: vxsat written by csrwi behind other work, then read back
  task automatic test_r5();
    /*verilator no_inline_task*/
    prologue();
    set_config(64, 64, 3);
    env.add(op_vv("vsaddu", F6_VSADDU, 8, 16, 24));
    env.add(csrwi(CSR_VXSAT, 5'd1));
    env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
    env.add(csrr(CSR_VXSAT));
    env.add(op_vv("vsaddu", F6_VSADDU, 8, 16, 24));
    env.add(csrwi(CSR_VXSAT, 5'd0));
    env.add(csrr(CSR_VXSAT));
    env.add(op_vv("vadd", F6_VADD, 0, 16, 24));
    env.add(csrw(CSR_VCSR, 64'd7));
    env.add(csrr(CSR_VXSAT));
    env.add(csrr(CSR_VXRM));
    env.add(vload(64, 8, VA_DATA));
    env.add(csrwi(CSR_VXSAT, 5'd0));
    env.add(csrr(CSR_VCSR));
    finish();
  endtask

  // R6: a kill in every cycle of a page-crossing load's pre-pass while its
  // second page is slow to translate; registers are compared at every kill
  task automatic test_r6();
    /*verilator no_inline_task*/
    bit [63:0] base = VA_DATA + 64'h1000 - 64'h100;
    prologue();
    env.check_after_kill = 1'b1;
    env.tlb_slow_extra[base[63:12] + 1] = 40;
    set_config(512, 8, 3);
    run_program();
    for (int delay = 0; delay < 60; delay += 1) begin
      env.kill_after_index = env.prog.size();
      env.kill_after_delay = delay;
      env.add(vload(8, 8, base));
      env.add(op_vi("vadd", F6_VADD, 16, 8, 5'd1));
      env.add(op_vx("vadd", F6_VADD, 8, 8, 64'(delay)));
      run_program();
      env.kill_after_index = -1;
    end
    finish();
  endtask

  // R7 and S2: a fault found behind older work, with a kill in every cycle
  // between the fault's TLB response and the trap response
  task automatic test_r7();
    /*verilator no_inline_task*/
    bit [63:0] base = VA_HOLE + 64'h1000 - 64'd32;
    longint    window;
    prologue();
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    env.resp_stall_pct = 0;
    set_config(64, 64, 3);

    // Measure the window once, then kill at each cycle of it
    window = 0;
    for (int delay = -1; delay <= window + 2; delay++) begin
      env.kill_after_fault = delay;
      env.fault_rsp_cycle = -1;
      env.trap_resp_cycle = -1;
      repeat (4) env.add(op_vv("vadd", F6_VADD, 8, 8, 16));
      env.add(vload(64, 24, base));
      env.add(op_vi("vadd", F6_VADD, 16, 16, 5'd1));
      run_program();
      if (delay == -1) begin
        window = env.trap_resp_cycle - env.last_fault_cycle;
        env.note($sformatf("fault to trap response window %0d cycles", window));
        if (window > 400) window = 400;
      end
    end
    env.kill_after_fault = -1;

    // Crossing load: the first page moves data, the second faults late
    env.tlb_slow_extra[base[63:12] + 1] = 30;
    env.check_after_kill = 1'b1;
    for (int delay = 0; delay < 50; delay += 2) begin
      env.kill_after_index = env.prog.size();
      env.kill_after_delay = delay;
      env.add(vload(64, 24, base));
      run_program();
      env.kill_after_index = -1;
    end
    finish();
  endtask

  // S3: producers of different LMUL covering one group
  task automatic test_s3();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 120;
    env.mem_lat_max = 200;
    set_config(64, 64, 3);
    env.add(vload(64, 16, VA_DATA + 64'h1000));
    env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
    set_config(8, 64, 0);
    env.add(op_vv("vadd", F6_VADD, 9, 1, 2));
    set_config(64, 64, 3);
    env.add(op_vv("vadd", F6_VADD, 0, 8, 16));
    env.add(vstore(64, 0, VA_DATA + 64'h3000));
    set_config(32, 64, 2);
    env.add(vload(64, 12, VA_DATA + 64'h2000));
    set_config(8, 64, 0);
    env.add(op_vi("vadd", F6_VADD, 13, 3, 5'd7));
    env.add(vload(64, 14, VA_DATA + 64'h2800));
    set_config(64, 64, 3);
    env.add(op_vv("vxor", F6_VXOR, 24, 8, 16));
    finish();
  endtask

  // S5: store and load through two virtual pages of one physical page
  task automatic test_alias();
    /*verilator no_inline_task*/
    prologue();
    env.map(VA_ALIAS, PA_DATA + 48'h3000);
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    set_config(64, 64, 3);
    for (int k = 0; k < 6; k++) begin
      int offset = 64 * env.rng.range(0, 40);
      env.add(vstore(64, 8 * (k % 4), VA_DATA + 64'h3000 + 64'(offset)));
      env.add(vload(64, 8 * ((k + 1) % 4), VA_ALIAS + 64'(offset + 64 * env.rng.range(0, 4))));
      env.add(vstore(64, 8 * ((k + 2) % 4), VA_ALIAS + 64'(offset)));
      env.add(vload(8, 8 * ((k + 3) % 4), VA_DATA + 64'h3000 + 64'(offset + 7)));
    end
    finish();
  endtask

  // Second review case 1: scalar accesses wait for idle_o behind vector stores
  task automatic test_scalar_order();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 60;
    env.mem_lat_max = 200;
    set_config(64, 64, 3);
    for (int k = 0; k < 8; k++) begin
      bit [63:0] base = VA_DATA + 64'(k * 1024);
      env.add(op_vx("vadd", F6_VADD, 8, 8, 64'(k)));
      env.add(vstore(64, 8, base));
      env.add(scalar_item(IT_SCALAR_LD, base + 64'(8 * env.rng.range(0, 63)), 8));
      env.add(scalar_item(IT_SCALAR_ST, base + 64'(8 * env.rng.range(0, 63)), 8,
                          env.rng.next64()));
      env.add(vload(64, 16, base));
      env.add(vstore(32, 16, base + 64'h200));
      env.add(scalar_item(IT_SCALAR_LD, base + 64'h200 + 64'(4 * env.rng.range(0, 63)), 4));
    end
    finish();
  endtask

  // Kills with an empty queue, a full queue, responses held back and a
  // trap hold, and interrupts at random during random work
  task automatic test_kill();
    /*verilator no_inline_task*/
    prologue();
    env.check_after_kill = 1'b1;
    env.add(ctl_item(IT_DRAIN));
    env.add(ctl_item(IT_KILL));
    set_config(64, 64, 3);

    // Full issue queue behind held responses
    run_program();
    env.resp_stall_pct = 100;
    env.kill_after_index = env.prog.size() + 3;
    env.kill_after_delay = 30;
    repeat (20) env.add(op_vv("vadd", F6_VADD, 8, 8, 16));
    fork
      begin
        wait_cycles(80);
        env.resp_stall_pct = 30;
      end
    join_none
    run_program();
    env.kill_after_index = -1;

    // Kill in the trap hold of an illegal instruction
    env.add(op_vv("vmul", F6_VMUL, 8, 8, 16, 1'b1, F3_MVV));
    repeat (6) env.add(op_vv("vadd", F6_VADD, 8, 8, 16));
    run_program();

    // Interrupts during random work
    env.irq_per_10k = 100;
    random_map(1'b1);
    random_stream(300, 1'b1, 1'b1);
    run_program();
    env.irq_per_10k = 0;
    env.check_after_kill = 1'b0;
    finish();
  endtask

  // As test_kill, with encodings that no build decodes in the trap hold and
  // in the random work
  task automatic test_kill_illegal();
    /*verilator no_inline_task*/
    prologue();
    env.check_after_kill = 1'b1;
    env.add(ctl_item(IT_DRAIN));
    env.add(ctl_item(IT_KILL));
    set_config(64, 64, 3);

    // Full issue queue behind held responses
    run_program();
    env.resp_stall_pct = 100;
    env.kill_after_index = env.prog.size() + 3;
    env.kill_after_delay = 30;
    repeat (20) env.add(op_vv("vadd", F6_VADD, 8, 8, 16));
    fork
      begin
        wait_cycles(80);
        env.resp_stall_pct = 30;
      end
    join_none
    run_program();
    env.kill_after_index = -1;

    // Kill in the trap hold of each kind of reserved encoding
    repeat (12) begin
      add_reserved();
      repeat (6) env.add(op_vv("vadd", F6_VADD, pick_reg(), pick_reg(), pick_reg()));
      run_program();
    end
    set_config(64, 64, 3);

    // Interrupts during random work
    env.irq_per_10k = 100;
    random_map(1'b1);
    random_stream(300, 1'b1, ILLEGAL_RESERVED);
    run_program();
    env.irq_per_10k = 0;
    env.check_after_kill = 1'b0;
    finish();
    if (env.illegal_traps == 0) env.fail("no illegal-instruction trap was seen");
  endtask

  task automatic test_random();
    /*verilator no_inline_task*/
    bit more;
    prologue();
    random_map(1'b0);
    do begin
      random_stream(1500, 1'b0, 1'b0);
      another_round(more);
    end while (more);
    finish();
  endtask

  task automatic test_random_fault();
    /*verilator no_inline_task*/
    bit more;
    prologue();
    random_map(1'b1);
    env.irq_per_10k = 30;
    env.tlb_lat_max = 20;
    do begin
      random_stream(1500, 1'b1, 1'b1);
      another_round(more);
    end while (more);
    finish();
  endtask

  task automatic test_random_illegal();
    /*verilator no_inline_task*/
    bit more;
    prologue();
    random_map(1'b1);
    env.irq_per_10k = 30;
    env.tlb_lat_max = 20;
    do begin
      random_stream(1500, 1'b1, ILLEGAL_RESERVED);
      another_round(more);
    end while (more);
    finish();
    if (env.illegal_traps == 0) env.fail("no illegal-instruction trap was seen");
  endtask

  task automatic test_backpressure();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    env.issue_gap_pct = 40;
    env.resp_stall_pct = 70;
    env.tlb_ready_pct = 25;
    env.ar_ready_pct = 20;
    env.aw_ready_pct = 20;
    env.w_ready_pct = 25;
    env.r_gap_pct = 50;
    env.b_gap_pct = 50;
    env.tlb_lat_max = 30;
    env.watchdog_cycles = 50000;
    random_stream(600, 1'b1, 1'b1);
    finish();
  endtask

  task automatic test_axi_error();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b0);
    env.r_err_pct = 10;
    env.b_err_pct = 10;
    env.bus_clear_pct = 20;
    env.irq_per_10k = 5;
    random_stream(800, 1'b0, 1'b0);
    finish();
    if (env.bus_errors == 0) env.fail("no bus error was injected");
  endtask

  // Reset in the middle of traffic, and an issue in the first cycle after it
  task automatic test_reset();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    env.issue_at_release = 1'b1;
    random_stream(900, 1'b1, 1'b1);
    repeat (3) begin
      wait_cycles(env.rng.range(300, 3000));
      pulse_reset(env.rng.range(1, 4));
    end
    finish();
  endtask

  // ------------------------------------------------------------------
  // Measurements

  // Copy bandwidth: vle64/vse64 at LMUL 8 against a fixed 40-cycle memory
  task automatic test_copy_bw();
    /*verilator no_inline_task*/
    real read_pct;
    real write_pct;
    prologue();
    quiet_world();
    set_config(64, 64, 3);
    run_program();
    env.measure = 1'b1;
    for (int k = 0; k < 48; k++) begin
      env.add(vload(64, 8 * (k % 4), VA_DATA + 64'(k * 512)));
      env.add(vstore(64, 8 * (k % 4), VA_DATA + 64'h8000 + 64'(k * 512)));
    end
    run_program();
    env.measure = 1'b0;
    read_pct = 100.0 * real'(env.r_beats) / real'(env.r_last - env.r_first + 1);
    write_pct = 100.0 * real'(env.w_beats) / real'(env.w_last - env.w_first + 1);
    $display("METRIC copy_bw_read_pct %0.1f target 80", read_pct);
    $display("METRIC copy_bw_write_pct %0.1f target 80", write_pct);
    finish();
    if (env.r_beats == 0 || env.w_beats == 0) env.fail("copy moved no data, nothing measured");
    if (read_pct < 80.0)
      env.fail($sformatf("copy read bandwidth %0.1f percent, below the 80 percent target",
                         read_pct));
    if (write_pct < 80.0)
      env.fail($sformatf("copy write bandwidth %0.1f percent, below the 80 percent target",
                         write_pct));
  endtask

  // Page-fault latency from the faulting TLB response to the trap response,
  // with nothing older and behind older work. Behind older work the start
  // is the later of the TLB response and the previous response.
  task automatic test_fault_latency();
    /*verilator no_inline_task*/
    longint alone;
    longint behind_raw;
    longint behind;
    prologue();
    quiet_world();
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    set_config(8, 64, 0);
    run_program();

    env.add(vload(64, 8, VA_HOLE + 64'h1000 - 64'd16));
    run_program();
    alone = env.trap_resp_cycle - env.last_fault_cycle;

    set_config(64, 64, 3);
    repeat (6) env.add(op_vv("vadd", F6_VADD, 8, 8, 16));
    env.add(vload(64, 24, VA_HOLE + 64'h1000 - 64'd16));
    run_program();
    behind_raw = env.trap_resp_cycle - env.last_fault_cycle;
    behind = env.trap_resp_cycle - (env.last_fault_cycle > env.trap_prev_resp_cycle ?
                                    env.last_fault_cycle : env.trap_prev_resp_cycle);
    $display("METRIC fault_latency %0d target 64", alone);
    $display("METRIC fault_latency_behind_work %0d target 64", behind);
    $display("METRIC fault_latency_behind_work_from_tlb %0d target none", behind_raw);
    finish();
    if (alone <= 0 || behind <= 0) env.fail("no page fault was measured");
    if (alone > 64)
      env.fail($sformatf("page fault answered %0d cycles after its TLB response, target 64",
                         alone));
    if (behind > 64)
      env.fail($sformatf("page fault behind work answered %0d cycles after the later of its TLB response and the previous response, target 64",
                         behind));
  endtask

  // Chaining latency seen at the ports. A pair of LMUL 1 vadd.vv (two
  // groups each) runs alone, once with the second reading the first's
  // result and once reading other registers. The extra completion time of
  // the dependent pair is the producer's read-to-write depth plus the
  // write-to-read chaining latency minus the two-cycle issue spacing. The
  // ALU needs at least two cycles from read to write, so the figure is an
  // upper bound on the chaining latency. At LMUL 8 the consumer should not
  // wait at all, since the producer's first groups are written long before
  // the consumer would read them, so any extra time there means the
  // consumer waited for more than the first group.
  //
  // Beside it we measure the latency directly inside the block, from the
  // producer's first bank write of a group to the consumer's first read of
  // that group: for the LMUL 1 pair above, for a load feeding an add and
  // for an add feeding a store at LMUL 8. The LMUL 8 add pair is left out
  // there, because its consumer waits for the ALU itself, not for data.
  task automatic test_chain_latency();
    /*verilator no_inline_task*/
    int     codes[2] = '{0, 3};
    longint extra[2];
    longint direct[3] = '{-1, -1, -1};
    string  pairs[3] = '{"vadd to vadd at LMUL 1", "vle64 to vadd at LMUL 1",
                         "vadd to vse64 at LMUL 8"};
    prologue();
    quiet_world();
    foreach (codes[c]) begin
      int     g = codes[c] == 3 ? 8 : 1;
      longint dependent = 0;
      longint independent = 0;
      set_config(vlmax(64, codes[c]), 64, codes[c]);
      run_program();
      for (int rep = 0; rep < 4; rep++) begin
        int first = env.prog.size();
        env.add(op_vv("vadd", F6_VADD, g, 2 * g, 3 * g));
        env.add(op_vv("vadd", F6_VADD, g == 8 ? 0 : 4, 2 * g, 3 * g));
        run_program();
        independent += env.resp_cycle[first + 1] - env.resp_cycle[first];
        first = env.prog.size();
        if (g == 1) arm_chain(register_groups(g, 1));
        env.add(op_vv("vadd", F6_VADD, g, 2 * g, 3 * g));
        env.add(op_vv("vadd", F6_VADD, g == 8 ? 0 : 4, g, 3 * g));
        run_program();
        dependent += env.resp_cycle[first + 1] - env.resp_cycle[first];
        if (g == 1) take_chain(direct[0], pairs[0]);
      end
      extra[c] = (dependent - independent) / 4;
    end

    set_config(8, 64, 0);
    for (int rep = 0; rep < 4; rep++) begin
      arm_chain(register_groups(8, 1));
      env.add(vload(64, 8, VA_DATA + 64'(rep * 256)));
      env.add(op_vv("vadd", F6_VADD, 4, 8, 3));
      run_program();
      take_chain(direct[1], pairs[1]);
    end
    set_config(64, 64, 3);
    for (int rep = 0; rep < 4; rep++) begin
      arm_chain(register_groups(8, 8));
      env.add(op_vv("vadd", F6_VADD, 8, 16, 24));
      env.add(vstore(64, 8, VA_DATA + 64'h4000 + 64'(rep * 512)));
      run_program();
      take_chain(direct[2], pairs[2]);
    end

    $display("METRIC chain_latency %0d target 3", extra[0]);
    $display("METRIC chain_wait_lmul8 %0d target 0", extra[1]);
    $display("METRIC chain_latency_direct %0d target 3", direct[0]);
    $display("METRIC chain_latency_direct_load %0d target 3", direct[1]);
    $display("METRIC chain_latency_direct_store_lmul8 %0d target 3", direct[2]);
    finish();
    if (extra[0] > 3)
      env.fail($sformatf("chaining costs %0d cycles at the ports, target 3", extra[0]));
    foreach (direct[k])
      if (direct[k] > 3)
        env.fail($sformatf("%s: consumer read its group %0d cycles after the producer's first write, target 3",
                           pairs[k], direct[k]));
  endtask

  function automatic logic [NUM_GROUPS-1:0] register_groups(int first, int count);
    /*verilator no_inline_task*/
    logic [NUM_GROUPS-1:0] groups = '0;
    for (int r = first; r < first + count; r++)
      for (int k = 0; k < GROUPS_PER_REG; k++) groups[r * GROUPS_PER_REG + k] = 1'b1;
    return groups;
  endfunction

  // Keep the worst figure of the armed pair; a pair not seen fails
  function automatic void take_chain(inout longint worst, input string pair);
    /*verilator no_inline_task*/
    chain_armed = 1'b0;
    if (chain_write_at < 0 || chain_read_at < 0) begin
      env.fail($sformatf("%s: chaining not seen inside the block (first write at %0d, consumer read at %0d)",
                         pair, chain_write_at, chain_read_at));
      return;
    end
    if (chain_read_at - chain_write_at > worst) worst = chain_read_at - chain_write_at;
  endfunction

  // ------------------------------------------------------------------
  // Multiply, divide and fixed point

  typedef struct {
    string    name;
    bit [5:0] funct6;
    bit [2:0] forms;
    int       kind;
  } unit_op_t;

  // kind: 0 same width, 1 widening, 2 narrowing; forms as in alu_ops
  unit_op_t mul_ops[$] = '{
    '{"vmul", F6_VMUL, 3'b011, 0}, '{"vmulh", F6_VMULH, 3'b011, 0},
    '{"vmulhu", F6_VMULHU, 3'b011, 0}, '{"vmulhsu", F6_VMULHSU, 3'b011, 0},
    '{"vdivu", F6_VDIVU, 3'b011, 0}, '{"vdiv", F6_VDIV, 3'b011, 0},
    '{"vremu", F6_VREMU, 3'b011, 0}, '{"vrem", F6_VREM, 3'b011, 0},
    '{"vmadd", F6_VMADD, 3'b011, 0}, '{"vnmsub", F6_VNMSUB, 3'b011, 0},
    '{"vmacc", F6_VMACC, 3'b011, 0}, '{"vnmsac", F6_VNMSAC, 3'b011, 0},
    '{"vwmulu", F6_VWMULU, 3'b011, 1}, '{"vwmulsu", F6_VWMULSU, 3'b011, 1},
    '{"vwmul", F6_VWMUL, 3'b011, 1}, '{"vwmaccu", F6_VWMACCU, 3'b011, 1},
    '{"vwmacc", F6_VWMACC, 3'b011, 1}, '{"vwmaccus", F6_VWMACCUS, 3'b010, 1},
    '{"vwmaccsu", F6_VWMACCSU, 3'b011, 1}
  };

  // The averages are OPMVV / OPMVX, the others OPIVV / OPIVX / OPIVI
  unit_op_t fixed_ops[$] = '{
    '{"vsaddu", F6_VSADDU, 3'b111, 0}, '{"vsadd", F6_VSADD, 3'b111, 0},
    '{"vssubu", F6_VSSUBU, 3'b011, 0}, '{"vssub", F6_VSSUB, 3'b011, 0},
    '{"vaaddu", F6_VAADDU, 3'b011, 0}, '{"vaadd", F6_VAADD, 3'b011, 0},
    '{"vasubu", F6_VASUBU, 3'b011, 0}, '{"vasub", F6_VASUB, 3'b011, 0},
    '{"vsmul", F6_VSMUL, 3'b011, 0}, '{"vssrl", F6_VSSRL, 3'b111, 0},
    '{"vssra", F6_VSSRA, 3'b111, 0}, '{"vnclipu", F6_VNCLIPU, 3'b111, 2},
    '{"vnclip", F6_VNCLIP, 3'b111, 2}
  };

  function automatic bit averaging(unit_op_t op);
    /*verilator no_inline_task*/
    return op.funct6 inside {F6_VAADDU, F6_VAADD, F6_VASUBU, F6_VASUB};
  endfunction

  // Registers that hold zero, all ones and the signed minimum at the
  // current SEW, refreshed before each operation. The signed maximum comes
  // in as a scalar.
  int special_regs[3] = '{8, 16, 24};

  function automatic bit [63:0] special_value(int which);
    /*verilator no_inline_task*/
    bit [63:0] sign = 64'd1 << (gen_sew - 1);
    case (which)
      0: return 64'd0;
      1: return ~64'd0;
      2: return sign;
      default: return sign - 64'd1;
    endcase
  endfunction

  function automatic void load_specials();
    /*verilator no_inline_task*/
    for (int k = 0; k < 3; k++) env.add(vmv_vx(special_regs[k], special_value(k)));
  endfunction

  function automatic bit [63:0] unit_scalar();
    /*verilator no_inline_task*/
    case (env.rng.range(0, 7))
      0: return special_value(0);
      1: return special_value(1);
      2: return special_value(2);
      3: return special_value(3);
      default: return random_scalar();
    endcase
  endfunction

  // One operation of a table entry in form 0 (vv), 1 (vx) or 2 (vi). Sources
  // favour the special registers, so division by zero, signed overflow and
  // saturation at both ends come up often.
  function automatic prog_item_t unit_item(unit_op_t op, int form, bit vm, bit is_mul);
    /*verilator no_inline_task*/
    bit       opm = is_mul || averaging(op);
    int       group = lmul_eighths(gen_lmul) < 8 ? 1 : lmul_eighths(gen_lmul) / 8;
    int       vd = op.kind == 1 ? pick_reg(16) : pick_reg();
    int       vs2 = op.kind == 2 ? pick_reg(16) : pick_reg();
    int       vs1 = pick_reg();
    if (op.kind != 2 && env.rng.chance(30)) vs2 = special_regs[env.rng.range(1, 2)];
    if (env.rng.chance(35)) vs1 = special_regs[env.rng.range(0, 1)];
    if (!vm && vd == 0) vd = op.kind == 1 ? 2 * group : group;
    case (form)
      0: return op_vv(op.name, op.funct6, vd, vs2, vs1, vm, opm ? F3_MVV : F3_IVV);
      1: return op_vx(op.name, op.funct6, vd, vs2, unit_scalar(), vm, opm ? F3_MVX : F3_IVX);
      default: return op_vi(op.name, op.funct6, vd, vs2, 5'(env.rng.next()), vm);
    endcase
  endfunction

  // Every form of every entry, masked and unmasked, at the current vtype
  function automatic void all_unit_ops(unit_op_t ops[$], bit is_mul);
    /*verilator no_inline_task*/
    foreach (ops[k]) begin
      load_specials();
      for (int form = 0; form < 3; form++) begin
        if (!ops[k].forms[form]) continue;
        env.add(unit_item(ops[k], form, 1'b1, is_mul));
        env.add(unit_item(ops[k], form, 1'b0, is_mul));
      end
    end
  endfunction

  // A random multiply, divide or fixed-point instruction, sometimes behind a
  // new vxrm or a vxsat read
  function automatic void random_unit_op();
    /*verilator no_inline_task*/
    bit is_mul = env.rng.chance(50);
    unit_op_t op;
    int form;
    if (env.rng.chance(8)) env.add(csrwi(CSR_VXRM, 5'(env.rng.range(0, 3))));
    if (env.rng.chance(5)) env.add(csrr(CSR_VXSAT));
    if (env.rng.chance(10)) load_specials();
    if (is_mul) op = mul_ops[env.rng.range(0, mul_ops.size() - 1)];
    else op = fixed_ops[env.rng.range(0, fixed_ops.size() - 1)];
    do form = env.rng.range(0, 2); while (!op.forms[form]);
    env.add(unit_item(op, form, !env.rng.chance(30), is_mul));
  endfunction

  // Every multiply and divide form at every legal SEW and LMUL
  task automatic test_imul();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    prologue();
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        int max;
        if (!legal_config(sews[s], codes[c])) continue;
        max = vlmax(sews[s], codes[c]);
        set_config(env.rng.chance(40) ? max : env.rng.range(1, max), sews[s], codes[c],
                   env.rng.chance(50), env.rng.chance(50));
        all_unit_ops(mul_ops, 1'b1);
        repeat (6) random_unit_op();
      end
    end
    finish();
  endtask

  // A consumer chained on a divide that is still iterating, then a kill at
  // several points of the divide; registers are compared after every kill
  task automatic test_div_chain();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int delays[8] = '{0, 1, 2, 5, 12, 40, 100, 300};
    prologue();
    foreach (sews[s]) begin
      set_config(vlmax(sews[s], 3), sews[s], 3);
      load_specials();
      env.add(op_vv("vdiv", F6_VDIV, 8, 24, 16, 1'b1, F3_MVV));
      env.add(op_vv("vadd", F6_VADD, 0, 8, 24));
      env.add(op_vv("vremu", F6_VREMU, 8, 0, 8, 1'b1, F3_MVV));
      env.add(op_vx("vdivu", F6_VDIVU, 16, 0, 64'd3, 1'b1, F3_MVX));
      env.add(op_vv("vmul", F6_VMUL, 24, 16, 16, 1'b1, F3_MVV));
      env.add(vstore(sews[s], 16, VA_DATA + 64'h2000));
      env.add(op_vx("vrem", F6_VREM, 8, 24, 64'd7, 1'b0, F3_MVX));
      env.add(op_vi("vxor", F6_VXOR, 16, 8, 5'd5));
    end
    run_program();

    env.check_after_kill = 1'b1;
    foreach (delays[k]) begin
      set_config(vlmax(64, 3), 64, 3);
      env.kill_after_index = env.prog.size();
      env.kill_after_delay = delays[k];
      env.add(op_vv("vdiv", F6_VDIV, 8, 24, 16, 1'b1, F3_MVV));
      env.add(op_vv("vadd", F6_VADD, 16, 8, 0));
      env.add(op_vv("vremu", F6_VREMU, 24, 16, 8, 1'b1, F3_MVV));
      run_program();
      env.kill_after_index = -1;
    end
    env.check_after_kill = 1'b0;
    finish();
  endtask

  // Fixed point at every SEW and LMUL in all four rounding modes, with
  // vxsat read back and cleared
  task automatic test_fixed();
    /*verilator no_inline_task*/
    int sews[4] = '{8, 16, 32, 64};
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    prologue();
    foreach (sews[s]) begin
      foreach (codes[c]) begin
        int max;
        if (!legal_config(sews[s], codes[c])) continue;
        max = vlmax(sews[s], codes[c]);
        set_config(env.rng.chance(40) ? max : env.rng.range(1, max), sews[s], codes[c],
                   env.rng.chance(50), env.rng.chance(50));
        for (int mode = 0; mode < 4; mode++) begin
          env.add(csrwi(CSR_VXRM, 5'(mode)));
          all_unit_ops(fixed_ops, 1'b0);
          env.add(csrr(CSR_VXSAT));
          env.add(csrwi(CSR_VXSAT, 5'd0));
        end
      end
    end

    // Saturation at both ends, directed
    set_config(32, 16, 1);
    load_specials();
    env.add(vmv_vx(30, 64'h7fff));
    env.add(op_vv("vsaddu", F6_VSADDU, 2, 16, 30));
    env.add(csrr(CSR_VCSR));
    env.add(csrwi(CSR_VXSAT, 5'd0));
    env.add(op_vv("vssubu", F6_VSSUBU, 2, 8, 30));
    env.add(csrr(CSR_VXSAT));
    env.add(op_vx("vsadd", F6_VSADD, 2, 30, 64'd1));
    env.add(op_vx("vssub", F6_VSSUB, 4, 24, 64'd1));
    env.add(op_vv("vsmul", F6_VSMUL, 6, 24, 24));
    env.add(csrr(CSR_VXSAT));
    set_config(32, 8, 0);
    env.add(op_vi("vnclipu", F6_VNCLIPU, 2, 16, 5'd0));
    env.add(op_vi("vnclip", F6_VNCLIP, 3, 30, 5'd0));
    env.add(op_vi("vnclip", F6_VNCLIP, 4, 30, 5'd8));
    env.add(csrr(CSR_VXSAT));
    finish();
  endtask

  // vl 0 and vstart at or above vl, under mask-undisturbed policy. With vl 0
  // nothing is written and vxsat stays clear. A nonzero vstart makes every
  // arithmetic instruction illegal, whatever vl is.
  task automatic test_units_vl0();
    /*verilator no_inline_task*/
    unit_op_t ops[$];
    ops = mul_ops;
    foreach (fixed_ops[k]) ops.push_back(fixed_ops[k]);
    prologue();
    env.add(csrwi(CSR_VXSAT, 5'd0));
    set_config(0, 32, 1, 1'b0, 1'b0);
    foreach (ops[k]) begin
      bit is_mul = k < mul_ops.size();
      for (int form = 0; form < 2; form++) begin
        if (!ops[k].forms[form]) continue;
        env.add(unit_item(ops[k], form, 1'b0, is_mul));
        env.add(unit_item(ops[k], form, 1'b1, is_mul));
      end
    end
    env.add(csrr(CSR_VXSAT));
    env.add(csrr(CSR_VL));

    set_config(4, 32, 1, 1'b0, 1'b0);
    foreach (ops[k]) begin
      bit is_mul = k < mul_ops.size();
      env.add(csrwi(CSR_VSTART, 5'(env.rng.pick('{4, 5, 9, 31}))));
      env.add(unit_item(ops[k], 0, 1'b0, is_mul));
      env.add(csrr(CSR_VSTART));
    end
    env.add(csrr(CSR_VXSAT));
    finish();
  endtask

  task automatic test_random_units();
    /*verilator no_inline_task*/
    bit more;
    prologue();
    random_map(1'b0);
    do begin
      random_stream(1500, 1'b0, 1'b0, 1'b1);
      another_round(more);
    end while (more);
    finish();
  endtask

  task automatic test_random_units_fault();
    /*verilator no_inline_task*/
    bit more;
    prologue();
    random_map(1'b1);
    env.irq_per_10k = 30;
    env.tlb_lat_max = 20;
    do begin
      random_stream(1500, 1'b1, 1'b1, 1'b1);
      another_round(more);
    end while (more);
    finish();
  endtask

  // ------------------------------------------------------------------
  // Kill timing. The block registers kill_i and flushes in the cycle after
  // it, judging the state at the end of the kill_i cycle.

  // kill_done_o never comes in the cycle right after kill_i
  function automatic void check_kill_done_gap(string where);
    /*verilator no_inline_task*/
    if (watch_kill_at >= 0 && watch_done_at >= 0 && watch_done_at - watch_kill_at < 2)
      env.fail($sformatf("%s: kill_done_o %0d cycle after kill_i, expected 2 or more", where,
                         watch_done_at - watch_kill_at));
  endfunction

  // An instruction presented from the cycle after kill_i waits through the
  // kill, is accepted in the cycle after kill_done_o and sees the CSRs of the
  // last retired instruction, not those of a flushed vset
  task automatic kill_offer(int delay);
    /*verilator no_inline_task*/
    bit [63:0] base = VA_DATA + 64'h5000 + 64'(64 * delay);
    int        load_index;
    int        vset_index;
    env.tlb_slow_extra[base[63:12]] = 30;
    set_config(8, 32, 0);
    run_program();
    load_index = env.prog.size();
    env.add(vload(32, 4, base));
    vset_index = env.prog.size();
    env.add(vsetvli(X_T0, X_A1, 64'd3, vtypei(32, 0)));
    env.offer_after_kill = env.prog.size();
    env.kill_after_index = vset_index;
    env.kill_after_delay = delay;
    env.add(csrr(CSR_VL));
    watch(load_index);
    run_program();
    env.kill_after_index = -1;
    env.tlb_slow_extra.delete(base[63:12]);
    if (env.offer_after_kill >= 0 || env.offer_accepted_cycle < 0)
      env.fail("the instruction offered after kill_i was never accepted");
    if (env.resp_cycle.exists(load_index) || env.resp_cycle.exists(vset_index))
      env.fail($sformatf("a flushed instruction responded (vle32.v %0d, vsetvli %0d)",
                         env.resp_cycle.exists(load_index), env.resp_cycle.exists(vset_index)));
    check_kill_done_gap($sformatf("offer after kill, delay %0d", delay));
  endtask

  // A vse64.v or vle64.v across a page end whose second page answers late,
  // or faults, killed at every cycle from the first page's TLB answer (or
  // three cycles before its first AWVALID or ARVALID, if that is earlier) to
  // three cycles past that valid. With kill_i in cycle t the access has moved
  // when its first valid rises in t + 1 or earlier, and then it responds
  // before kill_done_o. Otherwise it is flushed and the valid never rises
  // for it.
  //
  // The valid's cycle in a run without a kill decides which outcome is due.
  // A boundary one cycle early then fails at kill_i = valid - 1 (no
  // response, and no kill lands one cycle before the valid), one cycle late
  // at kill_i = valid - 2 (the valid rises for an access that should be
  // flushed). The core issues a flushed access again after kill_done_o, so
  // only the valids and responses up to kill_done_o belong to the killed one.
  task automatic kill_move_sweep(bit store, bit fault);
    /*verilator no_inline_task*/
    bit [63:0] base = (fault ? VA_HOLE : VA_DATA + 64'h7000) + 64'h1000 - 64'h20;
    bit [63:0] second_page = base + 64'h20;
    longint    tlb_offset;
    longint    bus_offset;
    longint    first_offset;
    longint    bus_at;
    int        index;
    bit        hit_moved = 1'b0;
    bit        hit_flushed = 1'b0;
    string     valid = store ? "AWVALID" : "ARVALID";
    string     variant = store ? "vse64.v" : "vle64.v";

    // A conditional of two string literals is padded to the longer one
    if (fault) variant = {variant, ", faulting second page"};
    else variant = {variant, ", slow second page"};

    env.tlb_slow_extra[second_page[63:12]] = 30;
    set_config(8, 64, 0);
    run_program();

    // Reference run without a kill
    index = env.prog.size();
    watch(index);
    env.add(store ? vstore(64, 8, base) : vload(64, 8, base));
    run_program();
    bus_at = store ? watch_aw_at : watch_ar_at;
    if (watch_tlb_at < 0 || watch_issue_at < 0 || bus_at < 0) begin
      env.fail($sformatf("%s: no TLB answer or no %s seen", variant, valid));
      return;
    end
    tlb_offset = watch_tlb_at - watch_issue_at;
    bus_offset = bus_at - watch_issue_at;
    first_offset = tlb_offset < bus_offset - 3 ? tlb_offset : bus_offset - 3;
    if (first_offset < 1) first_offset = 1;
    env.note($sformatf("%s: TLB answer %0d and first %s %0d cycles after the issue", variant,
                       tlb_offset, valid, bus_offset));

    for (longint offset = first_offset; offset <= bus_offset + 3; offset++) begin
      longint kill_offset;
      bit     due;
      bit     bus_by_kill;
      bit     responded;
      string  where;
      index = env.prog.size();
      watch(index);
      env.kill_after_index = index;
      env.kill_after_delay = int'(offset) - 1;
      env.add(store ? vstore(64, 8, base) : vload(64, 8, base));
      run_program();
      env.kill_after_index = -1;
      if (watch_kill_at < 0 || watch_done_at < 0) begin
        env.fail($sformatf("%s, kill %0d cycles after the issue: no kill_i or no kill_done_o seen",
                           variant, offset));
        continue;
      end

      bus_at = store ? watch_aw_at : watch_ar_at;
      kill_offset = watch_kill_at - watch_issue_at;
      where = $sformatf("%s, cycles after the issue: kill_i %0d, first %s %0d (%0d without a kill), response %0d, kill_done_o %0d",
                        variant, kill_offset, valid, bus_at < 0 ? -1 : bus_at - watch_issue_at,
                        bus_offset, watch_resp_at < 0 ? -1 : watch_resp_at - watch_issue_at,
                        watch_done_at - watch_issue_at);
      due = bus_offset <= kill_offset + 1;
      bus_by_kill = bus_at >= 0 && bus_at <= watch_kill_at + 1;
      responded = watch_resp_at >= 0 && watch_resp_at <= watch_done_at;

      if (responded != due)
        env.fail($sformatf("%s: the access %0s before kill_done_o, expected it %0s", where,
                           responded ? "responded" : "did not respond",
                           due ? "to respond" : "to be flushed"));
      else if (bus_by_kill != responded)
        env.fail($sformatf("%s: %s %0s by the cycle after kill_i, but the access %0s before kill_done_o",
                           where, valid, bus_by_kill ? "rose" : "did not rise",
                           responded ? "responded" : "did not respond"));
      if (!responded && bus_at >= 0 && bus_at <= watch_done_at)
        env.fail($sformatf("%s: %s rose %0d cycles after kill_i for a flushed access", where,
                           valid, bus_at - watch_kill_at));
      check_kill_done_gap(where);

      if (responded && bus_at == watch_kill_at + 1) hit_moved = 1'b1;
      if (!responded && (bus_at < 0 || bus_at > watch_done_at) && kill_offset == bus_offset - 2)
        hit_flushed = 1'b1;
    end
    env.tlb_slow_extra.delete(second_page[63:12]);
    if (!hit_moved)
      env.fail($sformatf("%s: no access responded after a kill one cycle before its first %s",
                         variant, valid));
    if (!hit_flushed)
      env.fail($sformatf("%s: no access was flushed by a kill two cycles before its first %s",
                         variant, valid));
  endtask

  task automatic test_kill_cycle();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    quiet_world();
    env.kill_same_cycle_pct = 0;

    // A kill at each cycle around a vset and its dependents, registers
    // compared after every kill
    env.check_after_kill = 1'b1;
    set_config(64, 64, 3);
    run_program();
    for (int delay = 0; delay < 12; delay++) begin
      for (int target = 0; target < 3; target++) begin
        env.kill_after_index = env.prog.size() + target;
        env.kill_after_delay = delay;
        watch(env.prog.size() + target);
        env.add(vset(5 + delay, 32, 1));
        env.add(op_vx("vadd", F6_VADD, 8, 8, 64'(delay)));
        env.add(csrwi(CSR_VXRM, 5'(delay % 4)));
        env.add(vset(3, 64, 0));
        env.add(op_vi("vxor", F6_VXOR, 9, 8, 5'(target)));
        env.add(csrr(CSR_VL));
        env.add(csrr(CSR_VXRM));
        run_program();
        env.kill_after_index = -1;
        check_kill_done_gap($sformatf("vset sequence, delay %0d", delay));
      end
    end
    env.check_after_kill = 1'b0;

    for (int delay = 0; delay < 4; delay++) kill_offer(delay);
    kill_move_sweep(1'b1, 1'b0);
    kill_move_sweep(1'b1, 1'b1);
    watch_index = -1;
    finish();
  endtask

  // A load moves at the grant of its first read burst, one cycle before
  // its first ARVALID, as a store does at its first write burst
  task automatic test_kill_load();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    quiet_world();
    env.kill_same_cycle_pct = 0;
    kill_move_sweep(1'b0, 1'b0);
    kill_move_sweep(1'b0, 1'b1);
    watch_index = -1;
    finish();
  endtask

  // A masked access with a misaligned base whose inactive elements run up
  // to one that straddles a page end, followed by a whole-register move.
  // The active element 3 is misaligned, so the access traps before any
  // translation; with no active element it retires without one.
  task automatic straddle_case(bit store, bit [4:0] mask);
    /*verilator no_inline_task*/
    bit [63:0] base = VA_HOLE + 64'h2ffb;
    int        first;
    env.add(vsetivli(X_T0, 5'd5, 10'(vtypei(32, 0, 1'b1, 1'b0))));
    env.add(vmv_vi(0, mask));
    run_program();
    first = env.prog.size();
    watch(first);
    if (store) env.add(vstore(32, 2, base, 1'b0));
    else env.add(vload(32, 2, base, 1'b0));
    env.add(vmvnr(6, 2, 1));
    run_program();
    if (watch_tlb_requests != 0 || watch_axi_requests != 0)
      env.fail($sformatf("%s with mask %0d: %0d TLB and %0d AXI requests, expected none",
                         store ? "vse32.v" : "vle32.v", mask, watch_tlb_requests,
                         watch_axi_requests));
    watch_index = -1;
  endtask

  task automatic test_vmvnr_after_fault();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    straddle_case(1'b0, 5'd8);
    straddle_case(1'b0, 5'd0);
    straddle_case(1'b1, 5'd8);
    straddle_case(1'b1, 5'd0);

    // Moves behind masked accesses that fault on an access-fault page and
    // on a missing page
    set_config(16, 64, 3);
    env.add(vload(64, 8, VA_HOLE + 64'h2000 - 64'h20, 1'b0));
    env.add(vmvnr(24, 8, 8));
    env.add(vstore(64, 16, VA_HOLE + 64'h1000 - 64'h40, 1'b0));
    env.add(vmvnr(16, 24, 8));
    env.add(vload(8, 8, VA_HOLE + 64'h1000 - 64'h8, 1'b0, LUMOP_FF));
    env.add(vmvnr(8, 16, 4));
    finish();
  endtask

  // WAR on v0: a masked vsub at LMUL 8 waits on a slow vs1 while a younger
  // load writes v0, which the vsub reads as its mask and in one shape as vs2
  // too. Each round is dumped and compared on its own.
  task automatic test_war_v0();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    for (int round = 0; round < 32; round++) begin
      int shape = round / 8;
      bit [63:0] slow_base = VA_DATA + 64'(env.rng.range(0, 63) * 64);
      bit [63:0] load_base = VA_DATA + 64'h2000 + 64'(round * 256);

      // Slow mask-load producer, then a chained vor into vs1
      set_config(env.rng.range(200, 256), 16, 3, 1'b1, 1'b0);
      env.add(vlm(8, slow_base));
      env.add(op_vi("vor", F6_VOR, 8, 8, 5'd8));

      // Shapes: v0 as vs2 and mask with a move behind, the same without
      // the move, v0 as mask only, v0 as vs2 only
      case (shape)
        0: begin
          env.add(op_vv("vsub", F6_VSUB, 24, 0, 8, 1'b0));
          env.add(vmvnr(16, 8, 8));
        end
        1: env.add(op_vv("vsub", F6_VSUB, 24, 0, 8, 1'b0));
        2: env.add(op_vv("vsub", F6_VSUB, 24, 16, 8, 1'b0));
        default: env.add(op_vv("vsub", F6_VSUB, 24, 0, 8));
      endcase
      env.add(vload(16, 0, load_base));

      for (int r = 0; r < 32; r += 8) env.add(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
      env.add(ctl_item(IT_CHECK));
    end
    finish();
  endtask

  // ------------------------------------------------------------------

  task automatic run_test(string name);
    /*verilator no_inline_task*/
    case (name)
      "smoke": test_smoke();
      "vset": test_vset();
      "csr": test_csr();
      "ialu": test_ialu();
      "ldst": test_ldst();
      "ff": test_ff();
      "vl0": test_vl0();
      "page_fault": test_page_fault();
      "misaligned": test_misaligned();
      "masked_misaligned": test_masked_misaligned();
      "vmvnr_self": test_vmvnr_self();
      "r1": test_r1();
      "r2": test_r2();
      "r3": test_r3();
      "r4": test_r4();
      "r5": test_r5();
      "r6": test_r6();
      "r7": test_r7();
      "s3": test_s3();
      "alias": test_alias();
      "scalar_order": test_scalar_order();
      "kill": test_kill();
      "kill_illegal": test_kill_illegal();
      "random_illegal": test_random_illegal();
      "random": test_random();
      "random_fault": test_random_fault();
      "backpressure": test_backpressure();
      "axi_error": test_axi_error();
      "reset": test_reset();
      "copy_bw": test_copy_bw();
      "fault_latency": test_fault_latency();
      "chain_latency": test_chain_latency();
      "spike": test_spike();
      "imul": test_imul();
      "div_chain": test_div_chain();
      "fixed": test_fixed();
      "units_vl0": test_units_vl0();
      "random_units": test_random_units();
      "random_units_fault": test_random_units_fault();
      "kill_cycle": test_kill_cycle();
      "kill_load": test_kill_load();
      "vmvnr_after_fault": test_vmvnr_after_fault();
      "war_v0": test_war_v0();
      default: begin
        bit found;
        // The FP tests are inlined, so they run in a fork of their own to get
        // a coroutine apart from the main one
        fork run_fp_test(name, found); join
        if (!found) run_perm_test(name, found);
        if (!found) run_mem_test(name, found);
        if (!found) run_bus_error_test(name, found);
        if (!found) run_order_test(name, found);
        if (!found) run_war_test(name, found);
        if (!found) run_bw_test(name, found);
        if (!found) run_progress_test(name, found);
        if (!found) run_trap_kill_test(name, found);
        if (!found) run_latency_test(name, found);
        if (!found) run_sparse_test(name, found);
        if (!found) env.fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask
