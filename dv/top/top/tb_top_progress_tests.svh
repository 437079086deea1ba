// Forward progress of every memory access kind under interrupt kills,
// reached from run_progress_test

  // ------------------------------------------------------------------
  // Kill rhythm

  // The core kills KILL_GAP cycles after it first hands over the watched
  // access and again KILL_GAP cycles after every kill_done_o, re-presenting
  // the access after each flush. After KILL_LIMIT flushes it stops killing,
  // so the access completes and the state is still compared.
  localparam int KILL_GAP = 200;
  localparam int KILL_LIMIT = 4;

  typedef struct {
    int     attempts;
    int     kills;
    int     flushes;
    int     flushed_requested;
    bit     answered;
    longint request_first;
    longint request_worst;
    longint tlb_last;
    longint resp_at;
  } attempt_log_t;

  attempt_log_t watched;
  bit           watched_stop;
  bit           watched_running;

  // Nothing else is in flight, so every ARVALID, AWVALID and TLB answer of
  // an attempt belongs to the watched item, also after its response, which
  // can come ahead of its data phase. Sampled a time unit after the falling
  // edge, where env.cycle already names the coming rising edge.
  task automatic watch_attempts(int index, bit kills);
    /*verilator no_inline_task*/
    bit     open = 1'b0;
    bit     live = 1'b0;
    bit     requested = 1'b0;
    longint accept_at = -1;
    longint first_accept = -1;
    watched = '{request_first: -1, request_worst: -1, tlb_last: -1, resp_at: -1, default: 0};
    watched_running = 1'b1;
    while (!watched_stop) begin
      @(negedge clk);
      #1;
      if (!rst_n) continue;

      // A response in the cycle of kill_done_o stands
      if (open && resp_valid && resp_ready && u_core.inflight.size() > 0 &&
          u_core.inflight[0].index == index) begin
        open = 1'b0;
        watched.answered = 1'b1;
        watched.resp_at = env.cycle - first_accept;
        if (kills) env.kill_at_cycle = -1;
      end

      if (live && (ar_valid || aw_valid) && !requested) begin
        longint offset = env.cycle - accept_at;
        requested = 1'b1;
        if (watched.attempts == 1) watched.request_first = offset;
        if (offset > watched.request_worst) watched.request_worst = offset;
      end
      if (live && tlb_rsp_valid && env.cycle - accept_at > watched.tlb_last)
        watched.tlb_last = env.cycle - accept_at;
      if (open && kill) watched.kills++;

      if (kill_done) begin
        if (open) begin
          watched.flushes++;
          if (requested) watched.flushed_requested++;
          open = 1'b0;
          live = 1'b0;
        end
        if (kills && !watched.answered && watched.flushes < KILL_LIMIT)
          env.kill_at_cycle = env.cycle + longint'(KILL_GAP);
        else env.kill_at_cycle = -1;
      end

      if (issue_valid && issue_ready && !kill && u_core.issue_index_q == index) begin
        open = 1'b1;
        live = 1'b1;
        requested = 1'b0;
        watched.attempts++;
        accept_at = env.cycle;
        if (first_accept < 0) begin
          first_accept = env.cycle;
          if (kills) env.kill_at_cycle = env.cycle + longint'(KILL_GAP);
        end
      end
    end
    env.kill_at_cycle = -1;
    watched_running = 1'b0;
  endtask

  // Setup behind a drain, then the access alone, then a register and
  // memory compare
  task automatic run_watched(prog_item_t setup[$], prog_item_t item, bit kills);
    /*verilator no_inline_task*/
    int index;
    foreach (setup[k]) env.add(setup[k]);
    env.add(ctl_item(IT_DRAIN));
    run_program();
    index = env.prog.size();
    env.add(item);
    env.add(ctl_item(IT_DRAIN));
    watched_stop = 1'b0;
    fork
      watch_attempts(index, kills);
    join_none
    run_program();
    watched_stop = 1'b1;
    while (watched_running) @(negedge clk);
    add_check();
    run_program();
  endtask

  // ------------------------------------------------------------------
  // Cases

  string progress_failures[$];
  int    progress_cases;

  // The access once without kills, for its timing, and once under the
  // rhythm. With slow set, its pre-pass must reach a translation answered
  // after the first kill would land, or the case proves nothing.
  task automatic progress_case(string label, prog_item_t setup[$], prog_item_t item, bit slow);
    /*verilator no_inline_task*/
    attempt_log_t quiet;
    string        text = label == "" ? item.text : $sformatf("%s (%s)", item.text, label);
    progress_cases++;

    run_watched(setup, item, 1'b0);
    quiet = watched;
    run_watched(setup, item, 1'b1);

    env.note($sformatf("%s: alone, first bus request %0d, last TLB answer %0d, response %0d cycles after the issue; under kills %0d apart, %0d attempts, %0d kills met, %0d flushes, response %0d cycles after the first issue, first bus request at most %0d cycles after an issue",
                       text, quiet.request_first, quiet.tlb_last, quiet.resp_at, KILL_GAP,
                       watched.attempts, watched.kills, watched.flushes, watched.resp_at,
                       watched.request_worst));

    if (quiet.request_first < 0 || quiet.resp_at < 0)
      progress_failures.push_back($sformatf("%s: no bus request or no response without kills",
                                            text));
    else if (quiet.resp_at <= KILL_GAP)
      progress_failures.push_back($sformatf("%s: responds %0d cycles after the issue, before the first kill, so no kill meets it",
                                            text, quiet.resp_at));
    else if (slow && quiet.tlb_last <= KILL_GAP)
      progress_failures.push_back($sformatf("%s: last TLB answer %0d cycles after the issue, so the pre-pass clears before the first kill",
                                            text, quiet.tlb_last));

    if (watched.flushes >= KILL_LIMIT)
      progress_failures.push_back($sformatf("%s: no response after %0d kills %0d cycles apart, first bus request %0d cycles after the issue without kills",
                                            text, watched.flushes, KILL_GAP,
                                            quiet.request_first));
    else if (!watched.answered)
      progress_failures.push_back($sformatf("%s: no response under kills", text));
    if (watched.flushed_requested > 0)
      progress_failures.push_back($sformatf("%s: flushed %0d times after its first bus request",
                                            text, watched.flushed_requested));
  endtask

  // VA_DATA pages: even ones translate at once, odd ones SLOW_EXTRA cycles
  // late. Every access starts on an even page and runs into an odd one with
  // its last eighth of elements, so the pre-pass walks nearly all of it
  // before it waits for the slow translation.
  localparam int SLOW_EXTRA = 300;

  function automatic void slow_odd_pages();
    /*verilator no_inline_task*/
    for (int p = 1; p < DATA_PAGES; p += 2) begin
      bit [63:0] va = VA_DATA + 64'(p * 4096);
      env.tlb_slow_extra[va[63:12]] = SLOW_EXTRA;
    end
  endfunction

  function automatic bit [63:0] fast_page();
    /*verilator no_inline_task*/
    return VA_DATA + 64'(2 * env.rng.range(1, DATA_PAGES / 2 - 2) * 4096);
  endfunction

  function automatic int fast_elements(int count);
    /*verilator no_inline_task*/
    return count - (count + 7) / 8;
  endfunction

  // Base of count elements stride bytes apart, stride at least the element
  // or segment size
  function automatic bit [63:0] across(int count, int stride);
    /*verilator no_inline_task*/
    return fast_page() + 64'(4096 - fast_elements(count) * stride);
  endfunction

  // Element 0 on a fast page, the tail on the odd page below it
  function automatic bit [63:0] across_down(int count, int stride);
    /*verilator no_inline_task*/
    return fast_page() + 64'((fast_elements(count) - 1) * stride);
  endfunction

  // Mask with the first INACTIVE elements off, then the vtype
  localparam int INACTIVE = 8;

  function automatic void config_setup(output prog_item_t setup[$], input int vl, int sew,
                                       int regs, bit masked);
    /*verilator no_inline_task*/
    setup.delete();
    if (masked) begin
      bit [63:0] pattern = env.rng.next64();
      pattern[INACTIVE-1:0] = '0;
      pattern[INACTIVE] = 1'b1;
      setup.push_back(vset(8, 64, 0));
      setup.push_back(vmv_vx(0, pattern));
    end
    setup.push_back(vset(vl, sew, lmul_code(regs * 8)));
  endfunction

  function automatic string case_label(bit masked, int vstart);
    /*verilator no_inline_task*/
    if (masked) return $sformatf("elements 0 to %0d inactive", INACTIVE - 1);
    if (vstart != 0) return $sformatf("vstart %0d", vstart);
    return "";
  endfunction

  // Unit-stride, optionally fault-only-first, nf fields at EEW eew and the
  // largest LMUL the fields allow
  task automatic unit_case(bit store, int eew, int nf, bit ff, bit masked = 1'b0,
                           int vstart = 0);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    int         regs = nf == 1 ? 8 : nf == 2 ? 4 : nf <= 4 ? 2 : 1;
    int         vl = vlmax(eew, lmul_code(regs * 8));
    bit [63:0]  base = across(vl, nf * eew / 8);
    config_setup(setup, vl, eew, regs, masked);
    if (vstart != 0) setup.push_back(csrw(CSR_VSTART, 64'(vstart)));
    progress_case(case_label(masked, vstart), setup,
                  nf == 1 ? (store ? vstore(eew, 8, base, !masked) :
                             vload(eew, 8, base, !masked, ff ? LUMOP_FF : LUMOP_UNIT)) :
                            segment(store, eew, nf, 8, base, !masked, ff), 1'b1);
  endtask

  // Strided, a segment or element and a gap apart, in either direction
  task automatic strided_case(bit store, int eew, int nf, bit descending, bit masked = 1'b0,
                              int vstart = 0);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    int         regs = nf == 1 ? 8 : nf == 2 ? 4 : nf <= 4 ? 2 : 1;
    int         vl = vlmax(eew, lmul_code(regs * 8));
    int         stride = nf * eew / 8 + eew / 8 * env.rng.range(0, 2);
    bit [63:0]  base = descending ? across_down(vl, stride) : across(vl, stride);
    config_setup(setup, vl, eew, regs, masked);
    if (vstart != 0) setup.push_back(csrw(CSR_VSTART, 64'(vstart)));
    progress_case(case_label(masked, vstart), setup,
                  strided(store, eew, nf, 8, base, descending ? -64'(stride) : 64'(stride),
                          !masked), 1'b1);
  endtask

  // Offsets step bytes apart in shuffled order. The first active element
  // gets one of the lowest fast ones, which lie on the fast page.
  function automatic void shuffled_offsets(output bit [63:0] values[$], input int count,
                                           int step, int first, int fast);
    /*verilator no_inline_task*/
    int order[$];
    values.delete();
    for (int k = 0; k < count; k++) order.push_back(k);
    for (int k = count - 1; k > 0; k--) begin
      int other = env.rng.range(0, k);
      int value = order[k];
      order[k] = order[other];
      order[other] = value;
    end
    if (order[first] >= fast) begin
      for (int k = 0; k < count; k++) begin
        if (order[k] < fast) begin
          int value = order[k];
          order[k] = order[first];
          order[first] = value;
          break;
        end
      end
    end
    foreach (order[k]) values.push_back(64'(order[k] * step));
  endfunction

  // Indexed, data at SEW sew with nf fields, distinct offsets so that a
  // store is exact. Index group in v16, data in v8. An ordered access makes
  // one round trip per field element, so vl is held to INDEXED_ELEMENTS and
  // vl x nf to INDEXED_FIELDS to keep the runs short.
  localparam int INDEXED_ELEMENTS = 64;
  localparam int INDEXED_FIELDS = 128;

  task automatic indexed_case(bit store, bit ordered, int index_eew, int sew, int nf,
                              bit masked = 1'b0, int vstart = 0);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    bit [63:0]  values[$];
    int         regs = nf == 1 ? 8 : nf == 2 ? 4 : nf <= 4 ? 2 : 1;
    int         step = nf * sew / 8;
    int         vl;
    int         first = masked ? INACTIVE : vstart;
    bit [63:0]  base;
    while (regs > 1 && regs * index_eew / sew > 8) regs /= 2;
    vl = vlmax(sew, lmul_code(regs * 8));
    if (index_eew == 8 && vl * step > 256) vl = 256 / step;
    if (vl > INDEXED_ELEMENTS) vl = INDEXED_ELEMENTS;
    if (vl * nf > INDEXED_FIELDS) vl = INDEXED_FIELDS / nf;
    base = across(vl, step);
    shuffled_offsets(values, vl, step, first, fast_elements(vl));
    config_setup(setup, vl, sew, regs, masked);
    setup.push_back(index_load(16, index_eew, values));
    if (vstart != 0) setup.push_back(csrw(CSR_VSTART, 64'(vstart)));
    progress_case(case_label(masked, vstart), setup,
                  indexed(store, ordered, index_eew, nf, 8, base, 16, !masked), 1'b1);
  endtask

  // Whole-register access of regs registers, element hint eew for a load
  task automatic whole_case(bit store, int regs, int eew);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    bit [63:0]  base = across(regs * VLENB / 8, 8);
    config_setup(setup, 16, 64, 1, 1'b0);
    progress_case("", setup, store ? vs_whole(regs, 8, base) : vl_whole(regs, eew, 8, base),
                  1'b1);
  endtask

  task automatic mask_case(bit store);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    bit [63:0]  base = across(8, 8);
    config_setup(setup, vlmax(8, 3), 8, 8, 1'b0);
    progress_case("", setup, store ? vsm(8, base) : vlm(8, base), 1'b1);
  endtask

  // ------------------------------------------------------------------
  // Masks with late or no active elements

  // Every attempt gets at least KILL_GAP kill-free cycles, far more than
  // the translation of one page with the TLB answering at once, so the
  // access must commit in its first attempt. We still let the first kill
  // land and fail on the second flush, because only the window between two
  // kills is bounded by the rule on forward progress.
  localparam int LATE_FLUSH_LIMIT = 2;

  // Mask bytes for count elements on the index pages, read back into v0 by
  // a vlm.v. Only element active is set, none when it is negative.
  function automatic prog_item_t mask_load(int active, int count);
    /*verilator no_inline_task*/
    bit [63:0] table_va;
    if (index_used + VLENB > INDEX_PAGES * 4096) index_used = 0;
    table_va = VA_INDEX + 64'(index_used);
    for (int k = 0; k < (count + 7) / 8; k++)
      env.poke(PA_INDEX + 48'(index_used + k),
               active >= 0 && k == active / 8 ? 8'(1 << (active % 8)) : 8'd0);
    index_used += VLENB;
    return vlm(0, table_va);
  endfunction

  // The access alone and then under the rhythm. It may respond before the
  // first kill, since no kill has to meet it here.
  task automatic late_case(string label, prog_item_t setup[$], prog_item_t item, bit active);
    /*verilator no_inline_task*/
    attempt_log_t quiet;
    string        text = $sformatf("%s (%s)", item.text, label);
    progress_cases++;

    run_watched(setup, item, 1'b0);
    quiet = watched;
    run_watched(setup, item, 1'b1);

    env.note($sformatf("%s: alone, first bus request %0d, response %0d cycles after the issue; under kills %0d apart, %0d attempts, %0d kills met, %0d flushes, response %0d cycles after the first issue",
                       text, quiet.request_first, quiet.resp_at, KILL_GAP, watched.attempts,
                       watched.kills, watched.flushes, watched.resp_at));

    if (quiet.resp_at < 0)
      progress_failures.push_back($sformatf("%s: no response without kills", text));
    if (active && quiet.request_first < 0)
      progress_failures.push_back($sformatf("%s: no bus request without kills", text));
    if (!active && (quiet.request_worst >= 0 || watched.request_worst >= 0))
      progress_failures.push_back($sformatf("%s: bus request with no active element", text));

    if (watched.flushes >= LATE_FLUSH_LIMIT)
      progress_failures.push_back($sformatf("%s: flushed by %0d kills %0d cycles apart, %0d kills met in all, response %0d cycles after the issue without kills",
                                            text, watched.flushes, KILL_GAP, watched.kills,
                                            quiet.resp_at));
    else if (!watched.answered)
      progress_failures.push_back($sformatf("%s: no response under kills", text));
    if (watched.flushed_requested > 0)
      progress_failures.push_back($sformatf("%s: flushed %0d times after its first bus request",
                                            text, watched.flushed_requested));
  endtask

  // The six element-wise masked forms on one page, vl 512 at e8 m8 and
  // vl 256 for the two-field segments at e8 m4. Only the last element is
  // active, or none. Indexed forms take all-zero indices from v24.
  task automatic late_forms(bit active);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    bit [63:0]  base = VA_DATA + 64'h4000;
    bit [63:0]  zeros[$];
    string      label = active ? "only the last element active" : "no element active";
    for (int k = 0; k < 512; k++) zeros.push_back('0);

    for (int store = 0; store < 2; store++) begin
      setup = '{vset(512, 8, lmul_code(64)), mask_load(active ? 511 : -1, 512)};
      late_case(label, setup, strided(1'(store), 8, 1, 8, base, 64'd1, 1'b0), active);

      setup.push_back(index_load(24, 8, zeros));
      late_case(label, setup, indexed(1'(store), 1'b0, 8, 1, 8, base, 24, 1'b0), active);

      setup = '{vset(256, 8, lmul_code(32)), mask_load(active ? 255 : -1, 256)};
      late_case(label, setup, segment(1'(store), 8, 2, 8, base, 1'b0), active);
    end
  endtask

  task automatic test_mem_kill_masked(string name);
    /*verilator no_inline_task*/
    progress_world();
    prologue();
    map_index_pages();
    run_program();
    late_forms(name == "mem_kill_masked_late");
    finish();
    progress_verdict(name);
  endtask

  // ------------------------------------------------------------------
  // Tests

  function automatic void progress_world();
    /*verilator no_inline_task*/
    quiet_world();
    env.kill_same_cycle_pct = 0;
    progress_failures.delete();
    progress_cases = 0;
  endfunction

  task automatic progress_verdict(string test);
    /*verilator no_inline_task*/
    foreach (progress_failures[k]) env.note($sformatf("FAILED CASE %s", progress_failures[k]));
    env.note($sformatf("%s: %0d of %0d cases failed", test, progress_failures.size(),
                       progress_cases));
    if (progress_cases == 0) env.fail($sformatf("%s: no case ran", test));
    if (progress_failures.size() > 0)
      env.fail($sformatf("%s: %0d of %0d cases failed, first: %s", test,
                         progress_failures.size(), progress_cases, progress_failures[0]));
  endtask

  // Segment accesses of 512 bytes on one page, the TLB answering at once.
  // The pre-pass walks one field element per cycle, so it takes about 512
  // cycles, longer than the gap between kills.
  task automatic test_mem_seg_kill();
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    bit [63:0]  page = VA_DATA + 64'h4000;
    progress_world();
    prologue();
    run_program();

    setup = '{vset(256, 8, 2)};
    progress_case("", setup, segment(1'b1, 8, 2, 8, page), 1'b0);
    setup = '{vset(64, 8, 0)};
    progress_case("", setup, segment(1'b0, 8, 8, 8, page + 64'h1000), 1'b0);
    setup = '{vset(256, 8, 2)};
    progress_case("", setup, segment(1'b0, 8, 2, 8, page + 64'h2000, 1'b1, 1'b1), 1'b0);
    finish();
    progress_verdict("mem_seg_kill");
  endtask

  // Single-field kinds: unit-stride, fault-only-first, strided, indexed,
  // whole-register and mask accesses, masked forms and a vstart
  task automatic kinds_single();
    /*verilator no_inline_task*/
    foreach (EEWS[e]) begin
      unit_case(1'b0, EEWS[e], 1, 1'b0);
      unit_case(1'b1, EEWS[e], 1, 1'b0);
      unit_case(1'b0, EEWS[e], 1, 1'b1);
      strided_case(1'b0, EEWS[e], 1, e % 2 == 1);
      strided_case(1'b1, EEWS[e], 1, e % 2 == 0);
      indexed_case(1'b0, 1'b1, EEWS[e], EEWS[e], 1);
      indexed_case(1'b0, 1'b0, EEWS[e], EEWS[e], 1);
      indexed_case(1'b1, 1'b1, EEWS[e], EEWS[e], 1);
      indexed_case(1'b1, 1'b0, EEWS[e], EEWS[e], 1);
    end
    whole_case(1'b0, 1, 8);
    whole_case(1'b0, 2, 16);
    whole_case(1'b0, 4, 32);
    whole_case(1'b0, 8, 64);
    whole_case(1'b1, 1, 8);
    whole_case(1'b1, 2, 8);
    whole_case(1'b1, 4, 8);
    whole_case(1'b1, 8, 8);
    mask_case(1'b0);
    mask_case(1'b1);

    unit_case(1'b0, 8, 1, 1'b0, 1'b1);
    unit_case(1'b1, 32, 1, 1'b0, 1'b1);
    unit_case(1'b0, 16, 1, 1'b1, 1'b1);
    strided_case(1'b0, 16, 1, 1'b0, 1'b1);
    strided_case(1'b1, 64, 1, 1'b1, 1'b1);
    indexed_case(1'b0, 1'b0, 16, 16, 1, 1'b1);
    indexed_case(1'b1, 1'b1, 32, 32, 1, 1'b1);

    unit_case(1'b0, 32, 1, 1'b0, 1'b0, 5);
    unit_case(1'b1, 8, 1, 1'b0, 1'b0, 5);
    unit_case(1'b0, 8, 1, 1'b1, 1'b0, 5);
    strided_case(1'b0, 64, 1, 1'b0, 1'b0, 5);
    indexed_case(1'b0, 1'b1, 16, 16, 1, 1'b0, 5);
    indexed_case(1'b1, 1'b0, 8, 8, 1, 1'b0, 5);
  endtask

  // Unit-stride segments, plain and fault-only-first, NF 2 to 8 at every EEW
  task automatic kinds_segment_unit();
    /*verilator no_inline_task*/
    for (int nf = 2; nf <= 8; nf++) begin
      foreach (EEWS[e]) begin
        unit_case(1'b0, EEWS[e], nf, 1'b0);
        unit_case(1'b1, EEWS[e], nf, 1'b0);
        unit_case(1'b0, EEWS[e], nf, 1'b1);
      end
    end
    unit_case(1'b0, 16, 4, 1'b0, 1'b1);
    unit_case(1'b1, 8, 3, 1'b0, 1'b1);
    unit_case(1'b0, 8, 2, 1'b1, 1'b1);
    unit_case(1'b0, 8, 8, 1'b0, 1'b0, 21);
    unit_case(1'b1, 16, 5, 1'b0, 1'b0, 9);
  endtask

  task automatic kinds_segment_strided();
    /*verilator no_inline_task*/
    for (int nf = 2; nf <= 8; nf++) begin
      foreach (EEWS[e]) begin
        strided_case(1'b0, EEWS[e], nf, (nf + e) % 2 == 1);
        strided_case(1'b1, EEWS[e], nf, (nf + e) % 2 == 0);
      end
    end
    strided_case(1'b0, 32, 3, 1'b0, 1'b1);
    strided_case(1'b1, 16, 2, 1'b1, 1'b1);
    strided_case(1'b0, 8, 6, 1'b1, 1'b0, 11);
  endtask

  // Index EEW rotates with the field count, ordered and unordered alternate
  task automatic kinds_segment_indexed();
    /*verilator no_inline_task*/
    for (int nf = 2; nf <= 8; nf++) begin
      foreach (EEWS[e]) begin
        int index_eew = EEWS[(nf + e) % 4];
        indexed_case(1'b0, (nf + e) % 2 == 0, index_eew, EEWS[e], nf);
        indexed_case(1'b1, (nf + e) % 2 == 1, index_eew, EEWS[e], nf);
      end
    end
    indexed_case(1'b0, 1'b1, 16, 8, 4, 1'b1);
    indexed_case(1'b1, 1'b0, 32, 16, 2, 1'b1);
    indexed_case(1'b0, 1'b0, 8, 16, 3, 1'b0, 7);
  endtask

  // Every access kind behind a fast first page and slow later ones, so
  // that its pre-pass outlasts the gap between kills. The kinds are split
  // over several test names to keep each run short.
  task automatic test_mem_kill_kinds(string name);
    /*verilator no_inline_task*/
    progress_world();
    prologue();
    map_index_pages();
    slow_odd_pages();
    run_program();
    case (name)
      "mem_kill_kinds_single": kinds_single();
      "mem_kill_kinds_seg_unit": kinds_segment_unit();
      "mem_kill_kinds_seg_strided": kinds_segment_strided();
      "mem_kill_kinds_seg_indexed": kinds_segment_indexed();
      default: env.fail($sformatf("no kind group for %s", name));
    endcase
    finish();
    progress_verdict(name);
  endtask

  // ------------------------------------------------------------------

  task automatic run_progress_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "mem_seg_kill": test_mem_seg_kill();
      "mem_kill_kinds_single", "mem_kill_kinds_seg_unit", "mem_kill_kinds_seg_strided",
      "mem_kill_kinds_seg_indexed": test_mem_kill_kinds(name);
      "mem_kill_masked_late", "mem_kill_masked_none": test_mem_kill_masked(name);
      default: found = 1'b0;
    endcase
  endtask
