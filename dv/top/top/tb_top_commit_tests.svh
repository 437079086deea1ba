// Commit of long loads under kills, and reset with a response held, reached
// from run_mem_test

  // ------------------------------------------------------------------
  // Load probe

  // One program item is watched through its attempts. An attempt runs from
  // an acceptance to the response or to the kill_done_o that flushes it.
  // Every kill met by an attempt is kept with its outcome. Sampled at the
  // falling edge, where the handshakes of the coming rising edge are settled.
  typedef struct {
    longint kill_at;
    longint done_at;
    longint accept_at;
    longint ar_at;
    bit     answered;
  } load_kill_t;

  int         watched_load = -1;
  longint     load_clock;
  bit         load_open;
  bit         load_answered;
  int         load_attempts;
  longint     load_first_accept;
  longint     load_accept_at;
  longint     load_ar_at;
  longint     load_kill_at;
  longint     load_resp_at;
  longint     load_request_worst;
  load_kill_t load_kills[$];

  function automatic void load_probe(int index);
    /*verilator no_inline_task*/
    watched_load = index;
    load_open = 1'b0;
    load_answered = 1'b0;
    load_attempts = 0;
    load_first_accept = -1;
    load_accept_at = -1;
    load_ar_at = -1;
    load_kill_at = -1;
    load_resp_at = -1;
    load_request_worst = -1;
    load_kills.delete();
  endfunction

  always @(negedge clk) begin
    load_clock++;
    if (!rst_n) begin
      load_open = 1'b0;
      load_kill_at = -1;
    end else if (watched_load >= 0) begin
      // The response first, because one in the cycle of kill_done_o stands
      if (load_open && resp_valid && resp_ready && u_core.inflight.size() > 0 &&
          u_core.inflight[0].index == watched_load) begin
        load_open = 1'b0;
        load_answered = 1'b1;
        load_resp_at = load_clock;
      end

      // Nothing else is in flight beside the watched load, so every ARVALID
      // of the attempt is its own
      if (load_open && ar_valid && load_ar_at < 0) begin
        load_ar_at = load_clock;
        if (load_ar_at - load_accept_at > load_request_worst)
          load_request_worst = load_ar_at - load_accept_at;
      end

      if (kill && load_kill_at < 0 && load_open) load_kill_at = load_clock;

      // A flushed load must not have raised ARVALID in its attempt. With
      // kill_i in cycle t, one raised by t + 1 means the first burst was
      // granted by t, so the load had moved and must respond. One raised
      // later was granted in or after the flush cycle, where no first
      // burst is granted.
      if (kill_done && load_kill_at >= 0) begin
        load_kills.push_back('{kill_at: load_kill_at, done_at: load_clock,
                               accept_at: load_accept_at, ar_at: load_ar_at,
                               answered: !load_open});
        if (load_open && load_ar_at >= 0) begin
          automatic longint after = load_ar_at - load_kill_at;
          automatic string when = $sformatf("t %s %0d", after < 0 ? "-" : "+",
                                            after < 0 ? -after : after);
          if (after <= 1)
            env.fail($sformatf("%s: flushed by kill_i in cycle t, with its first ARVALID in cycle %s, so its first read burst was granted by cycle t and the load had moved",
                               env.prog[watched_load].text, when));
          else
            env.fail($sformatf("%s: flushed by kill_i in cycle t, and its first ARVALID rose in cycle %s, after the flush cycle",
                               env.prog[watched_load].text, when));
        end
        load_open = 1'b0;
        load_kill_at = -1;
      end

      if (issue_valid && issue_ready && !kill && u_core.issue_index_q == watched_load) begin
        load_open = 1'b1;
        load_attempts++;
        load_accept_at = load_clock;
        load_ar_at = -1;
        load_kill_at = -1;
        if (load_first_accept < 0) load_first_accept = load_clock;
      end
    end
  end

  // A kill in the cycle after the first ARVALID of the watched load. The
  // core raises kill_i in the cycle after the rising edge at which
  // env.cycle equals kill_at_cycle, and env.cycle has moved on by the
  // falling edge, so the wait ends a time unit after it.
  bit kill_first_ar_armed;
  bit kill_first_ar_running;

  task automatic kill_after_first_ar();
    /*verilator no_inline_task*/
    kill_first_ar_running = 1'b1;
    do begin
      @(negedge clk);
      #1;
    end while (kill_first_ar_armed && !(load_open && load_ar_at == load_clock));
    if (kill_first_ar_armed) env.kill_at_cycle = env.cycle;
    kill_first_ar_armed = 1'b0;
    kill_first_ar_running = 1'b0;
  endtask

  // Kills at random gaps of KILL_GAP_MIN to KILL_GAP_MAX cycles after the
  // previous kill_done_o, or after the start
  localparam int KILL_GAP_MIN = 150;
  localparam int KILL_GAP_MAX = 400;
  bit kill_rhythm;
  bit kill_rhythm_running;

  task automatic kill_every_gap();
    /*verilator no_inline_task*/
    kill_rhythm_running = 1'b1;
    env.kill_at_cycle = env.cycle + longint'(env.rng.range(KILL_GAP_MIN, KILL_GAP_MAX));
    while (kill_rhythm) begin
      @(negedge clk);
      #1;
      if (kill_done)
        env.kill_at_cycle = env.cycle + longint'(env.rng.range(KILL_GAP_MIN, KILL_GAP_MAX));
    end
    env.kill_at_cycle = -1;
    kill_rhythm_running = 1'b0;
  endtask

  // ------------------------------------------------------------------
  // Long loads

  // Each access has 64 field elements, more than the translation buffer
  // holds, so its pre-pass cannot clear before its data phase has moved.
  // The setup items set the vtype and load the index group.
  typedef struct {
    prog_item_t setup[$];
    prog_item_t item;
    int         elements;
  } long_load_t;

  // Offsets from VA_WIDE of count elements of bytes each, element k on
  // page first + (k mod pages) of a shuffled order, at byte 0x100 + bytes x k
  function automatic void spread_offsets(output bit [63:0] values[$], input int first,
                                         int pages, int count, int bytes);
    /*verilator no_inline_task*/
    int order[$];
    values.delete();
    for (int p = 0; p < pages; p++) order.push_back(first + p);
    for (int p = pages - 1; p > 0; p--) begin
      int other = env.rng.range(0, p);
      int page = order[p];
      order[p] = order[other];
      order[other] = page;
    end
    for (int k = 0; k < count; k++)
      values.push_back(64'(order[k % pages] * 4096 + 256 + bytes * k));
  endfunction

  function automatic long_load_t long_indexed(bit ordered, int index_eew, int sew, int code,
                                              int pages);
    /*verilator no_inline_task*/
    long_load_t load;
    bit [63:0]  values[$];
    int         count = vlmax(sew, code);
    load.setup.push_back(vset(count, sew, code));
    if (index_eew == 8) begin
      // 8-bit offsets stay on one page, in its filled bytes
      for (int k = 0; k < count; k++) values.push_back(64'(8 * env.rng.range(0, 31)));
      load.setup.push_back(index_load(24, 8, values));
      load.item = indexed(1'b0, ordered, 8, 1, 8, wide_page(40) + 64'h100, 24);
    end else begin
      spread_offsets(values, 0, pages, count, sew / 8);
      load.setup.push_back(index_load(24, index_eew, values));
      load.item = indexed(1'b0, ordered, index_eew, 1, 8, VA_WIDE, 24);
    end
    load.elements = count;
    return load;
  endfunction

  function automatic long_load_t long_strided(int eew, int code, int nf, bit descending);
    /*verilator no_inline_task*/
    long_load_t load;
    int         count = vlmax(eew, code);
    int         bytes = eew / 8;
    bit [63:0]  stride = 64'd4096 + 64'(nf * bytes);
    bit [63:0]  base = wide_page(0) + 64'h100;
    load.setup.push_back(vset(count, eew, code));
    if (descending) begin
      stride = -stride;
      base = wide_page(WIDE_PAGES - 1) + 64'h2f8 - 64'(nf * bytes);
    end
    load.item = strided(1'b0, eew, nf, 8, base, stride);
    load.elements = count * nf;
    return load;
  endfunction

  function automatic void long_loads(output long_load_t loads[$]);
    /*verilator no_inline_task*/
    loads.delete();
    loads.push_back(long_indexed(1'b1, 64, 64, 3, 64));
    loads.push_back(long_indexed(1'b1, 16, 32, 2, 16));
    loads.push_back(long_indexed(1'b1, 8, 64, 3, 1));
    loads.push_back(long_indexed(1'b0, 64, 64, 3, 64));
    loads.push_back(long_indexed(1'b0, 32, 32, 2, 64));
    loads.push_back(long_strided(64, 3, 1, 1'b0));
    loads.push_back(long_strided(32, 2, 1, 1'b1));
    loads.push_back(long_strided(32, 1, 2, 1'b0));
  endfunction

  // Retire bound of a load under the kill rhythm, from its first
  // acceptance. The first attempt ends at the latest with the first kill,
  // KILL_GAP_MAX after the kill_done_o before it, and that kill ends within
  // KILL_LENGTH because nothing older is unanswered. The reissue comes
  // within ISSUE_SLACK of kill_done_o and makes its first read request
  // within REQUEST_LIMIT, before the next kill can come, so from then on
  // the load is committed. Its pre-pass has cleared and it responds at the
  // latest when every element has made a round trip of at most
  // mem_lat_max + ELEMENT_SLACK, one after the other.
  localparam int KILL_LENGTH = 100;
  localparam int ISSUE_SLACK = 20;
  localparam int REQUEST_LIMIT = KILL_GAP_MIN - ISSUE_SLACK;
  localparam int ELEMENT_SLACK = 40;

  function automatic longint retire_bound(int elements);
    /*verilator no_inline_task*/
    return longint'(KILL_GAP_MAX + KILL_LENGTH + ISSUE_SLACK + REQUEST_LIMIT +
                    elements * (env.mem_lat_max + ELEMENT_SLACK));
  endfunction

  // Setup and the load each behind a drain, so the load is alone in flight
  task automatic run_long_load(long_load_t load, bit kill_first_ar);
    /*verilator no_inline_task*/
    foreach (load.setup[k]) env.add(load.setup[k]);
    env.add(ctl_item(IT_DRAIN));
    run_program();
    load_probe(env.prog.size());
    env.add(load.item);
    env.add(ctl_item(IT_DRAIN));
    if (kill_first_ar) begin
      kill_first_ar_armed = 1'b1;
      fork
        kill_after_first_ar();
      join_none
    end
    run_program();
    kill_first_ar_armed = 1'b0;
    while (kill_first_ar_running) @(negedge clk);
    watched_load = -1;
  endtask

  // A kill in the cycle after the first ARVALID finds the load moved, so
  // it responds before kill_done_o and is not issued again
  task automatic long_load_killed_after_ar(long_load_t load);
    /*verilator no_inline_task*/
    string text = load.item.text;
    run_long_load(load, 1'b1);
    if (load_kills.size() != 1 || load_kills[0].ar_at < 0 ||
        load_kills[0].kill_at != load_kills[0].ar_at + 1)
      env.fail($sformatf("%s: no kill landed in the cycle after its first ARVALID (%0d kills)",
                         text, load_kills.size()));
    else if (!load_kills[0].answered || load_attempts != 1)
      env.fail($sformatf("%s: killed in the cycle after its first ARVALID, %0s before kill_done_o and accepted %0d times",
                         text, load_kills[0].answered ? "responded" : "no response",
                         load_attempts));
    else
      env.note($sformatf("%s: first ARVALID %0d cycles after the issue, kill in the next cycle, response %0d cycles before kill_done_o",
                         text, load_kills[0].ar_at - load_kills[0].accept_at,
                         load_kills[0].done_at - load_resp_at));
    add_check();
  endtask

  // The load under the kill rhythm, within its retire bound
  task automatic long_load_under_kills(long_load_t load, inout int flushes, inout int moved);
    /*verilator no_inline_task*/
    string  text = load.item.text;
    longint bound = retire_bound(load.elements);
    longint took;
    run_long_load(load, 1'b0);
    took = load_resp_at - load_first_accept;
    foreach (load_kills[k]) begin
      if (load_kills[k].answered && load_kills[k].ar_at >= 0) moved++;
      if (!load_kills[k].answered) flushes++;
    end
    env.note($sformatf("%s: %0d attempts, %0d kills met, response %0d cycles after the first issue (bound %0d), first ARVALID at most %0d cycles after an issue",
                       text, load_attempts, load_kills.size(), took, bound,
                       load_request_worst));
    if (!load_answered) env.fail($sformatf("%s: no response", text));
    else if (took > bound)
      env.fail($sformatf("%s: response %0d cycles after the first issue, bound %0d", text, took,
                         bound));
    if (load_request_worst > REQUEST_LIMIT)
      env.fail($sformatf("%s: first ARVALID %0d cycles after an issue, more than the %0d the bound allows under kills %0d cycles apart",
                         text, load_request_worst, REQUEST_LIMIT, KILL_GAP_MIN));
    add_check();
  endtask

  // vle64 across a page end whose second page answers 30 cycles late,
  // killed at each cycle from three before to three after its first
  // ARVALID, as the store sweep of kill_cycle does for AWVALID. With kill_i
  // in cycle t the load has moved when its first ARVALID rises in t + 1 or
  // earlier and then responds before kill_done_o. Otherwise it is flushed
  // with no ARVALID raised.
  task automatic kill_load_sweep();
    /*verilator no_inline_task*/
    bit [63:0] base = VA_DATA + 64'h6000 - 64'h20;
    bit [63:0] second_page = base + 64'h20;
    longint    ar_offset;
    longint    resp_offset;
    bit        hit_moved = 1'b0;
    bit        hit_flushed = 1'b0;

    env.tlb_slow_extra[second_page[63:12]] = 30;
    set_config(8, 64, 0);
    run_program();

    // Reference run without a kill
    load_probe(env.prog.size());
    env.add(vload(64, 8, base));
    run_program();
    if (load_ar_at < 0 || load_resp_at < 0) begin
      env.fail("load sweep: no ARVALID or no response seen for the reference load");
      return;
    end
    ar_offset = load_ar_at - load_accept_at;
    resp_offset = load_resp_at - load_accept_at;
    env.note($sformatf("load sweep: first ARVALID %0d and response %0d cycles after the issue",
                       ar_offset, resp_offset));
    if (resp_offset <= ar_offset + 4) begin
      env.fail("load sweep: the reference load responded too soon after its first ARVALID, so its pre-pass had cleared");
      return;
    end

    for (longint offset = ar_offset - 3; offset <= ar_offset + 3; offset++) begin
      longint kill_offset;
      bit     due;
      string  where;
      load_probe(env.prog.size());
      env.kill_after_index = env.prog.size();
      env.kill_after_delay = int'(offset) - 1;
      env.add(vload(64, 8, base));
      run_program();
      env.kill_after_index = -1;
      add_check();
      run_program();
      if (load_kills.size() == 0) begin
        env.fail($sformatf("load sweep, kill %0d cycles after the issue: no kill met the load",
                           offset));
        continue;
      end
      kill_offset = load_kills[0].kill_at - load_kills[0].accept_at;
      due = ar_offset <= kill_offset + 1;
      where = $sformatf("load sweep, cycles after the issue: kill_i %0d, first ARVALID %0d (%0d without a kill), kill_done_o %0d",
                        kill_offset,
                        load_kills[0].ar_at < 0 ? -1 : load_kills[0].ar_at - load_kills[0].accept_at,
                        ar_offset, load_kills[0].done_at - load_kills[0].accept_at);
      if (load_kills[0].answered != due)
        env.fail($sformatf("%s: the load %0s before kill_done_o, expected it %0s", where,
                           load_kills[0].answered ? "responded" : "did not respond",
                           due ? "to respond" : "to be flushed"));
      if (load_kills[0].answered && load_kills[0].ar_at == load_kills[0].kill_at + 1)
        hit_moved = 1'b1;
      if (!load_kills[0].answered && kill_offset == ar_offset - 2) hit_flushed = 1'b1;
    end
    watched_load = -1;
    env.tlb_slow_extra.delete(second_page[63:12]);
    add_check();
    if (!hit_moved) env.fail("load sweep: no load responded after a kill one cycle before its first ARVALID");
    if (!hit_flushed) env.fail("load sweep: no load was flushed by a kill two cycles before its first ARVALID");
  endtask

  task automatic test_mem_kill_progress();
    /*verilator no_inline_task*/
    long_load_t loads[$];
    int         flushes = 0;
    int         moved = 0;
    prologue();
    map_index_pages();
    map_wide_pages();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    run_program();

    long_loads(loads);
    foreach (loads[k]) long_load_killed_after_ar(loads[k]);

    begin
      int issue_gap = env.issue_gap_pct;
      int resp_stall = env.resp_stall_pct;
      int kill_same = env.kill_same_cycle_pct;
      int lat_min = env.mem_lat_min;
      int lat_max = env.mem_lat_max;
      quiet_world();
      env.kill_same_cycle_pct = 0;
      kill_load_sweep();
      env.issue_gap_pct = issue_gap;
      env.resp_stall_pct = resp_stall;
      env.kill_same_cycle_pct = kill_same;
      env.tlb_lat_max = 6;
      env.tlb_ready_pct = 80;
      env.ar_ready_pct = 80;
      env.aw_ready_pct = 80;
      env.w_ready_pct = 80;
      env.r_gap_pct = 15;
      env.b_gap_pct = 15;
      env.mem_lat_min = lat_min;
      env.mem_lat_max = lat_max;
    end

    kill_rhythm = 1'b1;
    fork
      kill_every_gap();
    join_none
    repeat (2) begin
      long_loads(loads);
      foreach (loads[k]) long_load_under_kills(loads[k], flushes, moved);
    end
    kill_rhythm = 1'b0;
    while (kill_rhythm_running) @(negedge clk);
    env.note($sformatf("kill rhythm: %0d kills, %0d flushed a watched load, %0d met one that had moved",
                       env.kills, flushes, moved));
    if (moved == 0) env.fail("no kill met a watched load after its first ARVALID");
    finish();
  endtask

  // ------------------------------------------------------------------
  // Reset while a response is offered and not taken

  // The core holds resp_ready_i low until a response of the items is
  // offered, and the reset falls a few cycles later. After the release the
  // core presents nothing for a while, and the block must offer nothing,
  // request nothing and show idle_o. Then the registers are loaded again,
  // the vtype is set and the lost items run again.
  task automatic reset_held_response(prog_item_t items[$], int sew, int code);
    /*verilator no_inline_task*/
    int  resume;
    bit  held = 1'b0;
    int  stall = env.resp_stall_pct;
    int  gap = env.issue_gap_pct;
    run_program();
    env.resp_stall_pct = 100;
    foreach (items[k]) env.add(items[k]);
    while (!held) begin
      @(negedge clk);
      held = resp_valid && !resp_ready;
    end
    repeat (env.rng.range(1, 20)) @(negedge clk);
    if (!resp_valid || resp_ready) env.fail("the held response was withdrawn before the reset");
    env.issue_gap_pct = 100;
    @(posedge clk);
    pulse_reset(env.rng.range(1, 4));
    resume = env.pc;

    for (int after = 0; after < 16; after++) begin
      @(negedge clk);
      if (resp_valid || kill_done || tlb_req_valid || ar_valid || aw_valid || w_valid ||
          bus_err_irq || !idle)
        env.fail($sformatf("cycle %0d after the reset with nothing issued: resp_valid_o %0d kill_done_o %0d tlb_req_valid_o %0d ARVALID %0d AWVALID %0d WVALID %0d bus_err_irq_o %0d idle_o %0d",
                           after, resp_valid, kill_done, tlb_req_valid, ar_valid, aw_valid,
                           w_valid, bus_err_irq, idle));
      if (after > 0 && !issue_ready)
        env.fail($sformatf("issue_ready_o low %0d cycles after the reset", after));
    end

    // Behind the four reloads that the reset put in
    env.prog.insert(resume + 4, vset(vlmax(sew, code), sew, code));
    env.resp_stall_pct = stall;
    env.issue_gap_pct = gap;
    run_program();
  endtask

  task automatic test_reset_response();
    /*verilator no_inline_task*/
    prog_item_t items[$];
    prologue();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    set_config(64, 64, 3);

    // A compute response held, with dependent work behind it
    items.push_back(op_vv("vadd", F6_VADD, 8, 16, 24));
    items.push_back(op_vx("vxor", F6_VXOR, 16, 8, env.rng.next64()));
    items.push_back(op_vv("vadd", F6_VADD, 24, 16, 8));
    items.push_back(csrr(CSR_VL));
    reset_held_response(items, 64, 3);
    add_check();

    // A load's response held while its reads and a store's writes are out
    items.delete();
    items.push_back(vload(64, 8, VA_DATA + 64'h1000));
    items.push_back(vstore(64, 16, VA_DATA + 64'h3000));
    items.push_back(op_vv("vadd", F6_VADD, 24, 8, 16));
    items.push_back(vstore(64, 24, VA_DATA + 64'h5000));
    reset_held_response(items, 64, 3);
    add_check();

    // A short program after the resets
    set_config(16, 32, 0);
    env.add(op_vv("vadd", F6_VADD, 1, 2, 3));
    env.add(vload(32, 4, VA_DATA + 64'h800));
    env.add(op_vv("vadd", F6_VADD, 5, 4, 1));
    env.add(vstore(32, 5, VA_DATA + 64'h900));
    env.add(vload(32, 6, VA_DATA + 64'h900));
    env.add(csrr(CSR_VL));
    env.add(csrr(CSR_VTYPE));
    finish();
    if (env.resets != 2) env.fail($sformatf("%0d resets, expected 2", env.resets));
  endtask
