// Kills placed after the trap responses of faulting segment accesses

  // ------------------------------------------------------------------
  // Kill placement monitor

  // A trap response that arrives while a kill is open needs no kill of its
  // own, so only traps outside a kill are paired with the next kill_i. The
  // delay asked for is read while the trap response is on the port, before
  // the core takes it.
  longint trap_kill_clock;
  longint trap_kill_trap_at = -1;
  int     trap_kill_expect;
  bit     trap_kill_open;
  int     trap_kill_seen[5];

  always @(negedge clk) begin
    trap_kill_clock++;
    if (!rst_n) begin
      trap_kill_trap_at = -1;
      trap_kill_open = 1'b0;
    end else if (env != null) begin
      if (resp_valid && resp_ready && resp.trap && !trap_kill_open) begin
        trap_kill_trap_at = trap_kill_clock;
        trap_kill_expect = env.next_trap_kill();
      end
      if (kill && !trap_kill_open) begin
        trap_kill_open = 1'b1;
        if (trap_kill_trap_at >= 0 && trap_kill_expect >= 0) begin
          if (trap_kill_clock - trap_kill_trap_at != longint'(trap_kill_expect))
            env.fail($sformatf("kill_i %0d cycles after the trap response, the test asked for %0d",
                               trap_kill_clock - trap_kill_trap_at, trap_kill_expect));
          else if (trap_kill_expect < 5) trap_kill_seen[trap_kill_expect]++;
        end
        trap_kill_trap_at = -1;
      end
      if (kill_done) trap_kill_open = 1'b0;
    end
  end

  function automatic void check_trap_kills(int least);
    /*verilator no_inline_task*/
    string counts = "";
    foreach (trap_kill_seen[delay]) begin
      counts = {counts, $sformatf(" %0d", trap_kill_seen[delay])};
      if (trap_kill_seen[delay] < least)
        env.fail($sformatf("%0d kills %0d cycles after a trap response, expected at least %0d",
                           trap_kill_seen[delay], delay, least));
    end
    env.note($sformatf("kills 0 to 4 cycles after a trap response:%s", counts));
  endfunction

  function automatic void fix_on_retry(bit [63:0] vaddr, bit [47:0] paddr);
    /*verilator no_inline_task*/
    env.fix_vpn.push_back(vaddr[63:12]);
    env.fix_page.push_back('{ppn: 36'(paddr[47:12]), huge: 1'b0, status: TLB_OK});
  endfunction

  function automatic void default_world();
    /*verilator no_inline_task*/
    env.issue_gap_pct = 20;
    env.resp_stall_pct = 20;
    env.tlb_lat_min = 1;
    env.tlb_lat_max = 6;
    env.tlb_ready_pct = 80;
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    env.ar_ready_pct = 80;
    env.aw_ready_pct = 80;
    env.w_ready_pct = 80;
    env.r_gap_pct = 15;
    env.b_gap_pct = 15;
  endfunction

  // ------------------------------------------------------------------
  // Directed case

  // A strided segment load faults at segment 9 and is retried, then a
  // unit-stride segment load faults at segment 29 field 1 with four
  // whole-register stores behind it. Every ready is high, the TLB answers in
  // one cycle and the memory in 20. Each round has pages of its own and
  // starts behind a few vsetvli that move the loads to other slots. With
  // drain set the core waits for the retried load to retire before it
  // presents the second vsetvli, otherwise it presents everything at once.
  //
  // With fill set, three more whole-register stores go ahead of the dump, so
  // the last dump stores wait for free slots and take over those of the
  // retried load and the vsetvli once they retire. The kill then flushes the
  // slot of the last run sent before the unit-stride load, while that load
  // still has runs of its own to send.
  task automatic seg_fault_round(int number, int first_delay, int second_delay, int pad,
                                 bit drain, bit fill);
    /*verilator no_inline_task*/
    bit [63:0] strided_base = VA_HOLE + 64'(number) * 64'h2_0000;
    bit [63:0] unit_base = strided_base + 64'h1_0000;
    int        page = number % 8;
    env.map(strided_base + 64'h7000, PA_DATA + 48'(page * 4096));
    env.map(unit_base, PA_DATA + 48'((page + 8) * 4096));
    fix_on_retry(strided_base + 64'h8000, PA_DATA + 48'((page + 16) * 4096));
    fix_on_retry(unit_base + 64'h1000, PA_DATA + 48'((page + 24) * 4096));
    env.trap_kill_next = '{first_delay, second_delay};

    repeat (pad) env.add(vsetvli(X_T0, 5'd0, '0, vtypei(8, 0)));
    env.add(vsetvli(X_T0, 5'd0, '0, vtypei(8, 0)));
    env.add(strided(1'b0, 8, 4, 16, strided_base + 64'h7dc0, 64'd64));
    if (drain) env.add(ctl_item(IT_DRAIN));
    env.add(vsetvli(X_T0, 5'd0, '0, vtypei(8, 0)));
    env.add(segment(1'b0, 8, 3, 8, unit_base + 64'hfa8));
    if (fill)
      for (int r = 8; r < 32; r += 8) env.add(vs_whole(8, r, VA_DUMP + 64'h800 + 64'(r * 64)));
    add_check();
    run_program();
    if (env.trap_kill_next.size() != 0)
      env.fail($sformatf("round %0d: %0d of its two traps did not come", number,
                         env.trap_kill_next.size()));
  endtask

  // The third pass adds gaps between the instructions the core presents, so
  // the stores reach the block at other distances from the fault. The last
  // pass fills every slot.
  task automatic test_seg_fault_kill();
    /*verilator no_inline_task*/
    int pads = 1;
    int gap_pct = 30;
    int number = 0;
    void'($value$plusargs("pads=%d", pads));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    prologue();
    quiet_world();
    env.mem_lat_min = 20;
    env.mem_lat_max = 20;
    env.trap_policy = TRAP_RETRY;
    run_program();

    for (int pass = 0; pass < 4; pass++) begin
      env.issue_gap_pct = pass == 2 ? gap_pct : 0;
      for (int pad = 0; pad < pads; pad++)
        for (int first_delay = 0; first_delay <= 4; first_delay++)
          for (int second_delay = 0; second_delay <= 4; second_delay++)
            seg_fault_round(number++, first_delay, second_delay, pad, pass % 2 == 0, pass == 3);
    end
    env.issue_gap_pct = 0;
    check_trap_kills(30 * pads);
    finish();
  endtask

  // ------------------------------------------------------------------
  // Random sweep

  // Page 0 of the window holds the segments before the fault, page 1 is
  // missing until the handler maps it, pages 2 and 3 take the rest
  localparam bit [63:0] VA_SEG_FAULT = VA_HOLE + 64'h100_0000;

  function automatic void seg_fault_map();
    /*verilator no_inline_task*/
    env.map(VA_SEG_FAULT, PA_DATA + 48'(4 * 4096));
    env.map(VA_SEG_FAULT + 64'h2000, PA_DATA + 48'(6 * 4096));
    env.map(VA_SEG_FAULT + 64'h3000, PA_DATA + 48'(7 * 4096));
    fix_on_retry(VA_SEG_FAULT + 64'h1000, PA_DATA + 48'(5 * 4096));
  endfunction

  // One segment access whose segment fault_element, field fault_field is
  // the first byte on page 1, then a few younger memory instructions. The
  // items go to case_items, and the configuration is left in place.
  function automatic string seg_fault_case(output prog_item_t case_items[$]);
    /*verilator no_inline_task*/
    int        eews[4] = '{8, 16, 32, 64};
    int        codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    bit [63:0] fault_page = VA_SEG_FAULT + 64'h1000;
    int        kind = env.rng.range(0, 3);
    bit        store = env.rng.chance(50);
    int        nf = env.rng.range(2, 8);
    int        eew;
    int        sew;
    int        code;
    int        element_bytes;
    int        vl;
    int        fault_element;
    int        fault_field;
    int        tries = 0;
    bit        fits;
    int        vd;
    bit [63:0] base;
    bit [63:0] stride;
    prog_item_t access;
    string     text;

    case_items.delete();

    // Configuration: the fields fit in eight registers from v8 or v16, an
    // index group in v24 to v31. Indexed data takes SEW, the others eew.
    do begin
      int emul;
      tries++;
      eew = eews[env.rng.range(0, 3)];
      sew = eews[env.rng.range(0, 3)];
      code = codes[env.rng.range(0, 6)];
      emul = lmul_eighths(code) * eew / sew;
      fits = legal_config(sew, code) && emul >= 1 && emul <= 64;
      if (kind < 2) fits &= nf * data_regs(emul) <= 8;
      else fits &= nf * data_regs(lmul_eighths(code)) <= 8;
    end while (!fits && tries < 200);
    if (!fits) begin
      env.fail("no legal segment configuration drawn");
      return "";
    end
    element_bytes = (kind < 2 ? eew : sew) / 8;
    vl = env.rng.range(2, vlmax(sew, code));
    fault_field = env.rng.range(0, nf - 1);
    vd = kind < 2 && env.rng.chance(50) ? 16 : 8;
    gen_sew = sew;
    gen_lmul = code;
    case_items.push_back(vset(vl, sew, code));

    case (kind)
      0: begin
        fault_element = env.rng.range(1, vl - 1);
        base = fault_page - 64'((fault_element * nf + fault_field) * element_bytes);
        access = segment(store, eew, nf, vd, base);
      end
      1: begin
        int limit;
        if (env.rng.chance(50)) stride = 64'((nf + env.rng.range(0, 4)) * element_bytes);
        else stride = 64'(64 * env.rng.range(1, 16));
        if (stride < 64'(nf * element_bytes)) stride = 64'(nf * element_bytes);
        limit = (4096 - fault_field * element_bytes) / int'(stride);
        fault_element = env.rng.range(1, vl - 1 < limit ? vl - 1 : limit);
        base = fault_page - 64'(fault_element) * stride - 64'(fault_field * element_bytes);

        // Everything past the fault stays below page 4
        limit = fault_element + 1 + (3 * 4096 - nf * element_bytes) / int'(stride);
        if (vl > limit) begin
          vl = limit;
          case_items[0] = vset(vl, sew, code);
        end
        access = strided(store, eew, nf, vd, base, stride);
      end
      default: begin
        bit [63:0] values[$];
        int below = eew == 8 ? 128 : 4096;
        int above = eew == 8 ? 127 : 2 * 4096;
        bit ordered = kind == 3;
        fault_element = env.rng.range(1, vl - 1);
        for (int k = 0; k < vl; k++) begin
          int slots;
          if (k == fault_element) begin
            values.push_back(64'(below - fault_field * element_bytes));
            continue;
          end
          slots = (k < fault_element ? below : below + above + 1) / element_bytes - nf;
          values.push_back(64'(env.rng.range(0, slots) * element_bytes));
        end
        base = fault_page - 64'(below);
        case_items.push_back(index_load(24, eew, values));
        access = indexed(store, ordered, eew, nf, vd, base, 24);
      end
    endcase
    case_items.push_back(access);
    text = $sformatf("%s at vl %0d, vtype e%0d %s, fault at segment %0d field %0d", access.text,
                     vl, sew, lmul_name(code), fault_element, fault_field);

    // Younger memory traffic, flushed by the kill and issued again after the retry
    repeat (env.rng.range(1, 3)) case_items.push_back(random_mem());
    return text;
  endfunction

  task automatic test_seg_fault_kill_sweep();
    /*verilator no_inline_task*/
    int cases = 8;
    void'($value$plusargs("cases=%d", cases));
    prologue();
    map_index_pages();
    random_map(1'b0);
    make_hot_bases(1'b0);
    seg_fault_map();
    env.trap_policy = TRAP_RETRY;
    run_program();

    for (int number = 0; number < cases; number++) begin
      prog_item_t case_items[$];
      string      text;
      bit         quiet = env.rng.chance(50);
      text = seg_fault_case(case_items);
      env.note($sformatf("case %0d, %s memory: %s", number, quiet ? "quiet" : "busy", text));
      if (quiet) begin
        quiet_world();
        env.mem_lat_min = 20;
        env.mem_lat_max = 20;
      end else begin
        default_world();
      end

      // The handler maps page 1, so each run unmaps it again at the end
      for (int delay = 0; delay <= 4; delay++) begin
        int traps = env.traps;
        env.trap_kill_after = delay;
        foreach (case_items[k]) env.add(case_items[k]);
        add_check();
        env.add(unmap_item(VA_SEG_FAULT + 64'h1000));
        run_program();
        if (env.traps == traps) env.fail($sformatf("case %0d did not trap", number));
      end
    end
    env.trap_kill_after = -1;
    default_world();
    check_trap_kills(cases);
    finish();
  endtask

  // ------------------------------------------------------------------

  task automatic run_trap_kill_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "seg_fault_kill": test_seg_fault_kill();
      "seg_fault_kill_sweep": test_seg_fault_kill_sweep();
      default: found = 1'b0;
    endcase
  endtask
