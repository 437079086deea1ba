// In-order completion of vl 0 instructions behind long work, and design
// review cases with the units the review names, reached from run_order_test

  // Acceptance cycle of each program item
  longint order_accepted[int];
  int     order_kills;

  always @(negedge clk)
    if (env != null && rst_n && issue_valid && issue_ready && !kill)
      order_accepted[u_core.issue_index_q] = env.cycle;

  // FP64 values that raise a known flag in a divide or an add
  localparam bit [63:0] F64_ONE = 64'h3ff0_0000_0000_0000;
  localparam bit [63:0] F64_HALF = 64'h3fe0_0000_0000_0000;
  localparam bit [63:0] F64_THREE = 64'h4008_0000_0000_0000;
  localparam bit [63:0] F64_MAX = 64'h7fef_ffff_ffff_ffff;
  localparam bit [63:0] F64_MIN_NORMAL = 64'h0010_0000_0000_0000;
  localparam bit [63:0] F64_SNAN = 64'h7ff0_0000_0000_0001;

  // One register group of FP values at SEW, loaded whole
  function automatic void order_fp_group(int vreg, int sew, fp_mix_e mix);
    /*verilator no_inline_task*/
    bit [63:0] base = fp_alloc(8 * VLENB);
    for (int e = 0; e < 8 * VLENB * 8 / sew; e++) begin
      bit [63:0] value = fp_value(sew, mix);
      for (int b = 0; b < sew / 8; b++)
        env.poke(env.phys(base + 64'(e * sew / 8 + b)), value[8*b+:8]);
    end
    env.add(vl_whole(8, 64, vreg, base));
  endfunction

  // Operands of vfdiv.vv v8, v16, v24 at e64 m8. The last group of the
  // divide raises DZ, NV, OF and UF, and elements 0 and 1 make an add of the
  // same registers raise NV and OF, so a vl 0 instruction on them that
  // computes anything shows in its flags.
  function automatic void order_fp_operands();
    /*verilator no_inline_task*/
    bit [63:0] dividend[64];
    bit [63:0] divisor[64];
    bit [63:0] base;

    foreach (dividend[e]) begin
      dividend[e] = fp_ordinary(64);
      divisor[e] = fp_ordinary(64);
    end
    dividend[0] = F64_SNAN;
    divisor[0] = F64_ONE;
    dividend[1] = F64_MAX;
    divisor[1] = F64_MAX;
    dividend[60] = F64_ONE;
    divisor[60] = 64'd0;
    dividend[61] = 64'd0;
    divisor[61] = 64'd0;
    dividend[62] = F64_MAX;
    divisor[62] = F64_HALF;
    dividend[63] = F64_MIN_NORMAL;
    divisor[63] = F64_THREE;

    base = fp_alloc(2 * 8 * VLENB);
    for (int e = 0; e < 64; e++)
      for (int b = 0; b < 8; b++) begin
        env.poke(env.phys(base + 64'(8 * e + b)), dividend[e][8*b+:8]);
        env.poke(env.phys(base + 64'(8 * VLENB + 8 * e + b)), divisor[e][8*b+:8]);
      end
    env.add(vl_whole(8, 64, 16, base));
    env.add(vl_whole(8, 64, 24, base + 64'(8 * VLENB)));
  endfunction

  // The younger item must have been accepted before the older one responded,
  // or the round never had both in flight
  function automatic void order_overlap(int older, int younger);
    /*verilator no_inline_task*/
    if (!order_accepted.exists(younger) || !env.resp_cycle.exists(older))
      env.fail($sformatf("item %0d or %0d never ran", older, younger));
    else if (order_accepted[younger] >= env.resp_cycle[older])
      env.fail($sformatf("%s accepted at cycle %0d, after %s responded at cycle %0d",
                         env.prog[younger].text, order_accepted[younger], env.prog[older].text,
                         env.resp_cycle[older]));
  endfunction

  // Both consumers of v8 at vl 64, then a compare of every register and of
  // memory with the model
  function automatic void order_consumers(bit [63:0] store_base);
    /*verilator no_inline_task*/
    set_config(64, 64, 3);
    env.add(vstore(64, 8, store_base));
    env.add(op_vv("vadd", F6_VADD, 16, 8, 24));
    env.add_final_dump();
  endfunction

  // A kill a few cycles after the acceptance of one item, with registers and
  // memory compared after it
  function automatic void order_kill(bit enable, int index, int delay);
    /*verilator no_inline_task*/
    if (!enable) return;
    env.check_after_kill = 1'b1;
    env.kill_after_index = index;
    env.kill_after_delay = delay;
    order_kills = env.kills;
  endfunction

  function automatic void order_kill_end(bit enable);
    /*verilator no_inline_task*/
    if (!enable) return;
    if (env.kills == order_kills) env.fail("the round's kill was never raised");
    env.check_after_kill = 1'b0;
    env.kill_after_index = -1;
  endfunction

  // Long FP divide, then vl 0 work in the FMA (cross) or in the FP divide
  // unit itself (same), then the consumers. The last two rounds kill while
  // the divide runs, after the vl 0 work has been accepted.
  task automatic test_vl0_order_fp(bit same_unit);
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    for (int round = 0; round < 6; round++) begin
      bit [2:0] frm = 3'(env.rng.range(0, 4));
      bit       vm = round % 2 == 0;
      int       long_index;
      int       short_index;

      order_fp_operands();
      set_config(64, 64, 3);
      long_index = env.prog.size();
      env.add(fp_named_vv("vfdiv", 8, 16, 24, 1'b1, frm));
      set_config(0, 64, 3);
      short_index = env.prog.size();
      if (same_unit) begin
        env.add(fp_named_vv("vfsqrt.v", 8, 16, 0, vm, frm));
        env.add(fp_named_vv("vfdiv", 8, 16, 24, !vm, frm));
      end else begin
        env.add(fp_named_vv("vfadd", 8, 16, 24, vm, frm));
        env.add(fp_named_vv("vfmacc", 8, 16, 24, !vm, frm));
      end

      // A reader of v8 in the unit of the vl 0 instructions
      if (round >= 2) begin
        set_config(64, 64, 3);
        if (same_unit) env.add(fp_named_vv("vfsgnjn", 0, 8, 8, 1'b1, frm));
        else env.add(fp_named_vv("vfmul", 0, 8, 16, 1'b1, frm));
      end
      order_consumers(VA_DATA + 64'h4000 + 64'(round * 8 * VLENB));
      order_kill(round >= 4, short_index + 1, 10 * round);
      run_program();
      order_kill_end(round >= 4);
      order_overlap(long_index, short_index);
      order_overlap(long_index, short_index + 1);
    end
    finish();
  endtask

  // A stream of LMUL 8 ALU work whose head waits for a slow load, then
  // vadd.vv and vsadd.vv with vl 0 in the same unit, then the consumers.
  // The stream saturates, so vxsat of each retire is checked as well. The
  // last two rounds kill while the stream waits.
  task automatic test_vl0_order_ialu();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 150;
    env.mem_lat_max = 200;
    for (int round = 0; round < 6; round++) begin
      bit vm = round % 2 == 0;
      int last_index;
      int short_index;

      set_config(64, 64, 3);
      env.add(vload(64, 16, VA_DATA + 64'h1000 + 64'(round * 8 * VLENB)));
      env.add(op_vv("vsadd", F6_VSADD, 8, 16, 24));
      env.add(op_vv("vadd", F6_VADD, 8, 8, 16));
      env.add(op_vv("vsadd", F6_VSADD, 8, 8, 24));
      if (round >= 2) env.add(op_vv("vxor", F6_VXOR, 0, 24, 16));
      last_index = env.prog.size();
      env.add(op_vv("vsub", F6_VSUB, 8, 8, 24));
      set_config(0, 64, 3);
      short_index = env.prog.size();
      env.add(op_vv("vadd", F6_VADD, 8, 8, 16, vm));
      env.add(op_vv("vsadd", F6_VSADD, 8, 16, 24, !vm));
      order_consumers(VA_DATA + 64'h4000 + 64'(round * 8 * VLENB));
      order_kill(round >= 4, short_index + 1, 10 * round);
      run_program();
      order_kill_end(round >= 4);
      order_overlap(last_index, short_index);
      order_overlap(last_index, short_index + 1);
    end
    finish();
  endtask

  // Memory instructions with vstart at or above vl behind the long divide,
  // mask-undisturbed. They name an unmapped page, so any access traps. An
  // arithmetic instruction with vstart not zero is illegal, and its trap
  // must come behind the divide's retire.
  task automatic test_vl0_order_vstart();
    /*verilator no_inline_task*/
    bit [63:0] hole = VA_HOLE + 64'h40;
    int        long_index;
    int        short_index;
    prologue();
    fp_areas_reset();
    for (int round = 0; round < 2; round++) begin
      bit [2:0] frm = 3'(env.rng.range(0, 4));

      order_fp_operands();
      set_config(64, 64, 3);
      long_index = env.prog.size();
      env.add(fp_named_vv("vfdiv", 8, 16, 24, 1'b1, frm));
      set_config(4, 64, 3);
      env.add(csrwi(CSR_VSTART, 5'd4));
      short_index = env.prog.size();
      env.add(vload(64, 8, hole, 1'b0));
      env.add(csrwi(CSR_VSTART, 5'd9));
      env.add(vload(64, 8, hole, round == 0));
      env.add(csrwi(CSR_VSTART, 5'd4));
      env.add(vstore(64, 8, hole, 1'b0));
      env.add(csrwi(CSR_VSTART, 5'd31));
      env.add(vstore(64, 8, hole, round == 1));
      env.add(csrr(CSR_VSTART));
      set_config(0, 64, 3);
      env.add(vload(64, 8, hole, 1'b0));
      order_consumers(VA_DATA + 64'h4000 + 64'(round * 8 * VLENB));
      run_program();
      order_overlap(long_index, short_index);
      order_overlap(long_index, short_index + 6);
      order_overlap(long_index, short_index + 9);
    end

    // The illegal instruction stops decode, so it comes last
    order_fp_operands();
    set_config(64, 64, 3);
    long_index = env.prog.size();
    env.add(fp_named_vv("vfdiv", 8, 16, 24));
    set_config(4, 64, 3);
    env.add(csrwi(CSR_VSTART, 5'd4));
    short_index = env.prog.size();
    env.add(fp_named_vv("vfadd", 8, 16, 24, 1'b0));
    env.add(csrr(CSR_VSTART));
    order_consumers(VA_DATA + 64'h6000);
    run_program();
    order_overlap(long_index, short_index);
    if (env.illegal_traps != 1)
      env.fail($sformatf("%0d illegal instruction traps, expected 1", env.illegal_traps));
    finish();
  endtask

  // R1 with the FMA: vfmacc.vf v8, f0, v16, vfadd.vv v24, v8, v9,
  // vfmacc.vf v8, f1, v17, vse.v v8 at LMUL 1. In every other round the
  // first vfmacc waits for a slow load of v16.
  task automatic test_r1_fma();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    env.mem_lat_min = 100;
    env.mem_lat_max = 200;
    for (int round = 0; round < 6; round++) begin
      int sew = round < 2 ? 64 : round < 4 ? 32 : 16;
      set_config(vlmax(sew, 0), sew, 0);
      if (round % 2 == 0) begin
        order_fp_group(8, sew, FP_TAME);
        order_fp_group(16, sew, FP_TAME);
      end
      env.add(fp_named_vf("vfmacc", 8, 16, fp_scalar_of(sew, FP_TAME)));
      env.add(fp_named_vv("vfadd", 24, 8, 9));
      env.add(fp_named_vf("vfmacc", 8, 17, fp_scalar_of(sew, FP_TAME)));
      env.add(vstore(sew, 8, VA_DATA + 64'h2000 + 64'(round * VLENB)));
      env.add_final_dump();
      run_program();
    end
    finish();
  endtask

  // R2 with the FP divide: vfdiv.vv v8 at e64 m8, a write of v8 at vl 4 in
  // the ALU, the FMA or the FP divide unit, then vse64.v v8 at vl 64
  task automatic test_r2_fdiv();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    for (int round = 0; round < 4; round++) begin
      int long_index;
      order_fp_operands();
      set_config(64, 64, 3);
      long_index = env.prog.size();
      env.add(fp_named_vv("vfdiv", 8, 16, 24));
      set_config(4, 64, 3);
      case (round)
        0: env.add(op_vi("vadd", F6_VADD, 8, 8, 5'd1));
        1: env.add(fp_named_vv("vfadd", 8, 16, 24));
        2: env.add(fp_named_vv("vfsgnj", 8, 16, 24));
        default: env.add(op_vi("vadd", F6_VADD, 8, 8, 5'd1, 1'b0));
      endcase
      set_config(64, 64, 3);
      env.add(vstore(64, 8, VA_DATA + 64'h4000 + 64'(round * 8 * VLENB)));
      env.add_final_dump();
      run_program();
      order_overlap(long_index, long_index + 2);
    end
    finish();
  endtask

  // R4 (a) with FP units: a masked vfadd.vv v8, v8, v16, v0.t at LMUL 8
  // behind a slow load of v16, then vmflt.vf v0, which must wait for the
  // vfadd's last mask read
  task automatic test_r4_fp();
    /*verilator no_inline_task*/
    int sews[3] = '{64, 32, 16};
    prologue();
    fp_areas_reset();
    env.mem_lat_min = 100;
    env.mem_lat_max = 200;
    foreach (sews[s]) begin
      int sew = sews[s];
      set_config(vlmax(sew, 3), sew, 3);
      order_fp_group(8, sew, FP_TAME);
      order_fp_group(24, sew, FP_TAME);
      env.add(fp_named_vf("vmfgt", 0, 24, fp_scalar_of(sew, FP_TAME)));
      order_fp_group(16, sew, FP_MIX);
      env.add(fp_named_vv("vfadd", 8, 8, 16, 1'b0));
      env.add(fp_named_vf("vmflt", 0, 24, fp_scalar_of(sew, FP_TAME)));
      env.add(vstore(sew, 8, VA_DATA + 64'h4000 + 64'(s * 8 * VLENB)));
      env.add_final_dump();
      run_program();
    end
    finish();
  endtask

  // R7 with a long vfsqrt.v: a load behind it faults at element 4, and a
  // kill comes at each delay after the fault's TLB response, before and
  // after the trap response. Registers and memory are compared after every
  // kill.
  task automatic test_r7_fsqrt();
    /*verilator no_inline_task*/
    bit [63:0] base = VA_HOLE + 64'h1000 - 64'd32;
    int        delays[$] = '{-1, 0, 1, 2, 3, 5, 8, 13, 30, 60, 120, 250, 400};
    longint    window;
    prologue();
    fp_areas_reset();
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    env.resp_stall_pct = 0;
    env.check_after_kill = 1'b1;
    window = 0;
    for (int k = 0; k < delays.size(); k++) begin
      env.kill_after_fault = delays[k];
      env.fault_rsp_cycle = -1;
      env.trap_resp_cycle = -1;
      order_fp_group(16, 64, FP_MIX);
      set_config(64, 64, 3);
      env.add(fp_named_vv("vfsqrt.v", 8, 16, 0, 1'b1, 3'(k % 5)));
      env.add(vload(64, 24, base));
      env.add(op_vi("vadd", F6_VADD, 16, 16, 5'd1));
      env.add(fp_named_vv("vfadd", 0, 8, 16));
      run_program();

      // The sqrt must hold the trap back long enough for the late kills
      if (k == 0) begin
        window = env.trap_resp_cycle - env.last_fault_cycle;
        env.note($sformatf("fault to trap response window %0d cycles", window));
        if (window < longint'(delays[delays.size() - 1]) + 20)
          env.fail($sformatf("fault to trap response window %0d cycles, too short", window));
        for (longint delay = window - 2; delay <= window + 2; delay++)
          delays.push_back(int'(delay));
      end
    end
    env.kill_after_fault = -1;
    env.check_after_kill = 1'b0;
    finish();
  endtask

  // WAR on a source read at two widths: a .w instruction at e16 m2 (or e32
  // m2) reads v4 to v7 as its wide vs2 and v4 and v5 as its narrow vs1. The
  // upper half of vs2 comes from a slow load, and a younger instruction of
  // another unit writes v4 and v5. The narrow vs1 reads each group two steps
  // after the wide vs2 has read it for the last time.
  task automatic test_war_wide();
    /*verilator no_inline_task*/
    prologue();
    fp_areas_reset();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    for (int round = 0; round < 32; round++) begin
      int shape = round / 8;
      int sew = shape == 3 ? 32 : 16;
      bit [63:0] slow_base = VA_DATA + 64'(env.rng.range(0, 63) * 64);

      set_config(vlmax(sew, 1), sew, 1);
      env.add(vload(sew, 6, slow_base));
      case (shape)
        0: begin
          env.add(fp_vv("vfwadd.w", FP6_VFWADDW, 16, 4, 4));
          env.add(op_vi("vadd", F6_VADD, 4, 4, 5'd1));
        end
        1: begin
          env.add(op_vv("vwadd.w", F6_VWADD_W, 16, 4, 4, 1'b1, F3_MVV));
          env.add(op_vx("vmul", F6_VMUL, 4, 4, 64'd3, 1'b1, F3_MVX));
        end
        2: begin
          env.add(op_vv("vnsrl", F6_VNSRL, 16, 4, 4));
          env.add(op_vx("vmul", F6_VMUL, 4, 4, 64'd3, 1'b1, F3_MVX));
        end
        default: begin
          env.add(fp_vv("vfwsub.w", FP6_VFWSUBW, 16, 4, 4));
          env.add(op_vi("vadd", F6_VADD, 4, 4, 5'd1));
        end
      endcase

      for (int r = 0; r < 32; r += 8) env.add(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
      env.add(ctl_item(IT_CHECK));
    end
    finish();
  endtask

  // First read grant and first write of one watched group each
  int     watch_read_group = -1;
  int     watch_write_group = -1;
  longint watch_read_at;
  longint watch_write_at;

  // Left out of the netlist build, which keeps no internal channel names
`ifndef MVU_NETLIST
  always @(negedge clk) begin
    if (env != null && rst_n) begin
      for (int q = 0; q < NUM_RQ; q++)
        if (watch_read_group >= 0 && watch_read_at < 0 && u_dut.vrf_rq_valid[q] &&
            u_dut.vrf_rq_ready[q] && reads_group(u_dut.vrf_rq[q], watch_read_group))
          watch_read_at = env.cycle;
      for (int p = 0; p < NUM_WP; p++)
        if (watch_write_group >= 0 && watch_write_at < 0 && u_dut.wr_done[p].valid &&
            int'(u_dut.wr_done[p].group) == watch_write_group)
          watch_write_at = env.cycle;
    end
  end
`endif

  // One round of vl0_chain. A long producer, then, with_empty set, an
  // instruction with no active element in the producer's unit, then a reader
  // of that instruction's destination (vadd.vv v6, v4, v4) and a writer of
  // one of its registers, neither of which depends on the producer. The gaps
  // run from the acceptance of the reader and the writer to their first read
  // and write of the watched groups.
  task automatic vl0_chain_round(int kind, bit with_empty, output longint read_gap,
                                 output longint write_gap, output bit waited);
    /*verilator no_inline_task*/
    bit [63:0] hole = VA_HOLE + 64'h40;
    int        long_index;
    int        empty_index;
    int        read_index;
    int        write_index;
    int        write_reg;

    if (kind < 2) order_fp_operands();
    set_config(64, 64, 3);
    run_program();

    long_index = env.prog.size();
    if (kind < 2) env.add(fp_named_vv("vfdiv", 8, 16, 24));
    else env.add(vload(64, 8, VA_DATA + 64'h2000));
    set_config(kind == 3 ? 16 : 0, 64, 1);
    if (kind == 3) env.add(csrwi(CSR_VSTART, 5'd20));
    empty_index = env.prog.size();
    if (with_empty) begin
      case (kind)
        0: env.add(fp_named_vv("vfsqrt.v", 4, 2, 0));
        1: env.add(fp_named_vv("vfdiv", 4, 2, 2, 1'b0));
        2: env.add(vload(64, 4, hole));
        default: env.add(vstore(64, 4, hole));
      endcase
    end

    set_config(16, 64, 1);
    read_index = env.prog.size();
    env.add(op_vv("vadd", F6_VADD, 6, 4, 4));
    write_index = env.prog.size();
    case (kind)
      0: write_reg = 2;
      1: write_reg = 0;
      default: write_reg = 4;
    endcase
    if (kind == 1) env.add(op_vv("vmseq", F6_VMSEQ, 0, 4, 4));
    else env.add(op_vv("vmul", F6_VMUL, write_reg, kind == 0 ? 4 : 2, kind == 0 ? 4 : 2, 1'b1,
                       F3_MVV));

    watch_read_group = 4 * GROUPS_PER_REG;
    watch_write_group = write_reg * GROUPS_PER_REG;
    watch_read_at = -1;
    watch_write_at = -1;
    run_program();
    watch_read_group = -1;
    watch_write_group = -1;

    if (watch_read_at < 0 || watch_write_at < 0) begin
      env.fail($sformatf("round %0d: reader or writer never seen (read at %0d, write at %0d)",
                         kind, watch_read_at, watch_write_at));
      return;
    end
    read_gap = watch_read_at - order_accepted[read_index];
    write_gap = watch_write_at - order_accepted[write_index];

    // A compute producer responds at its completion
    waited = kind < 2 && (watch_read_at >= env.resp_cycle[long_index] ||
                          watch_write_at >= env.resp_cycle[long_index]);
    if (with_empty) order_overlap(long_index, empty_index);
  endtask

  // Each kind of round runs without and with the empty instruction. The empty
  // instruction writes nothing, so its registers are ready for a reader or
  // writer exactly when they would be without it. We allow it the cost of one
  // chaining step of the specification, 3 cycles from the write that makes a
  // group readable to the consumer's first read grant, over the run without it.
  task automatic test_vl0_chain();
    /*verilator no_inline_task*/
    string  kinds[4] = '{"vfsqrt.v behind vfdiv.vv", "masked vfdiv.vv behind vfdiv.vv",
                         "vle64.v behind a slow vle64.v", "vse64.v at vstart 20 behind a slow vle64.v"};
    longint worst = 0;
    prologue();
    quiet_world();
    env.mem_lat_min = 300;
    env.mem_lat_max = 300;
    fp_areas_reset();
    foreach (kinds[kind]) begin
      longint read_alone, write_alone, read_gap, write_gap;
      bit waited_alone, waited;
      vl0_chain_round(kind, 1'b0, read_alone, write_alone, waited_alone);
      vl0_chain_round(kind, 1'b1, read_gap, write_gap, waited);
      $display("vl0_chain %s: read %0d cycles after acceptance (%0d without it), write %0d (%0d)",
               kinds[kind], read_gap, read_alone, write_gap, write_alone);
      if (read_gap - read_alone > worst) worst = read_gap - read_alone;
      if (write_gap - write_alone > worst) worst = write_gap - write_alone;
      if (waited_alone || waited)
        env.fail($sformatf("%s: the reader or the writer waited for the producer's response",
                           kinds[kind]));
      else if (read_gap - read_alone > 3 || write_gap - write_alone > 3)
        env.fail($sformatf("%s: the empty instruction delays its reader by %0d and its writer by %0d cycles, at most 3",
                           kinds[kind], read_gap - read_alone, write_gap - write_alone));
    end
    $display("METRIC vl0_chain_delay %0d target 3", worst);
    finish();
  endtask

  task automatic run_order_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "vl0_order": test_vl0_order_fp(1'b0);
      "vl0_order_fdiv": test_vl0_order_fp(1'b1);
      "vl0_order_ialu": test_vl0_order_ialu();
      "vl0_order_vstart": test_vl0_order_vstart();
      "vl0_chain": test_vl0_chain();
      "r1_fma": test_r1_fma();
      "r2_fdiv": test_r2_fdiv();
      "r4_fp": test_r4_fp();
      "r7_fsqrt": test_r7_fsqrt();
      "war_wide": test_war_wide();
      default: found = 1'b0;
    endcase
  endtask
