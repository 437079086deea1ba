// Copy bandwidth over placed page frames, reached from run_bw_test

  localparam int BW_PAIRS = 96;
  localparam int BW_PAGES = BW_PAIRS * 512 / 4096;
  localparam bit [63:0] VA_COPY = 64'h0000_0010_0000_0000;
  localparam longint BW_FRAMES = longint'(1) << PPN_W;

  // Frames of the fixed map (PA_DATA up to the end of the huge page)
  localparam longint BW_RESERVED_LOW = longint'(PA_DATA[47:12]);
  localparam longint BW_RESERVED_HIGH = longint'(PA_HUGE[47:12]) + HUGE_BYTES / 4096;

  // ------------------------------------------------------------------
  // Beat monitor. Beats are counted at the rising edge with the cycle
  // number, as the memory model counts them, so both spans agree.

  bit     bw_watch;
  longint bw_read_at[$];
  longint bw_write_at[$];

  always @(posedge clk) begin
    if (env != null && bw_watch && rst_n) begin
      if (r_valid && r_ready) bw_read_at.push_back(env.cycle);
      if (w_valid && w_ready) bw_write_at.push_back(env.cycle);
    end
  end

  // Beats per cycle over the middle 80% of the beats
  function automatic real middle_pct(longint at[$]);
    /*verilator no_inline_task*/
    int first = at.size() / 10;
    int last = at.size() - 1 - at.size() / 10;
    if (last <= first) return 0.0;
    return 100.0 * real'(last - first + 1) / real'(at[last] - at[first] + 1);
  endfunction

  // ------------------------------------------------------------------
  // Placement

  function automatic bit frame_free(longint frame, longint taken[$]);
    /*verilator no_inline_task*/
    if (frame < 0 || frame >= BW_FRAMES) return 1'b0;
    if (frame >= BW_RESERVED_LOW && frame < BW_RESERVED_HIGH) return 1'b0;
    foreach (taken[k]) if (taken[k] == frame) return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint random_frame();
    /*verilator no_inline_task*/
    return longint'(env.rng.next64() % 64'(BW_FRAMES));
  endfunction

  // Source and destination bases, page-aligned and apart by at least the copy
  function automatic void copy_bases(output bit [63:0] source, output bit [63:0] destination);
    /*verilator no_inline_task*/
    longint first;
    longint second;
    first = longint'(env.rng.next() & 32'h00ff_ffff);
    do second = longint'(env.rng.next() & 32'h00ff_ffff);
    while (second > first - BW_PAGES && second < first + BW_PAGES);
    source = VA_COPY + 64'(first * 4096);
    destination = VA_COPY + 64'(second * 4096);
  endfunction

  // Page k of the source goes to frames[2k], page k of the destination to frames[2k + 1]
  function automatic void map_copy(bit [63:0] source, bit [63:0] destination,
                                   longint frames[$]);
    /*verilator no_inline_task*/
    for (int k = 0; k < BW_PAGES; k++) begin
      bit [47:0] source_pa = 48'(frames[2 * k] * 4096);
      bit [47:0] destination_pa = 48'(frames[2 * k + 1] * 4096);
      env.map(source + 64'(k * 4096), source_pa);
      env.map(destination + 64'(k * 4096), destination_pa);
      env.fill_random(source_pa, 4096);
      env.fill_random(destination_pa, 4096);
    end
  endfunction

  // ------------------------------------------------------------------
  // Copy run and verdict. The data is checked before the rates are judged,
  // so a failing run still prints both channels and compares its memory.

  task automatic copy_bw_run(string name, bit [63:0] source, bit [63:0] destination);
    /*verilator no_inline_task*/
    real read_pct;
    real write_pct;
    real read_middle;
    real write_middle;
    string missed;

    quiet_world();
    env.add(vsetvli(X_T0, 5'd0, '0, vtypei(64, 3)));
    run_program();

    bw_read_at.delete();
    bw_write_at.delete();
    bw_watch = 1'b1;
    env.measure = 1'b1;
    for (int k = 0; k < BW_PAIRS; k++) begin
      env.add(vload(64, 8 * (k % 4), source + 64'(k * 512)));
      env.add(vstore(64, 8 * (k % 4), destination + 64'(k * 512)));
    end
    run_program();
    env.measure = 1'b0;
    bw_watch = 1'b0;

    if (env.r_beats == 0 || env.w_beats == 0) env.fail("copy moved no data, nothing measured");
    if (longint'(bw_read_at.size()) != env.r_beats || bw_read_at[0] != env.r_first ||
        bw_read_at[$] != env.r_last ||
        longint'(bw_write_at.size()) != env.w_beats || bw_write_at[0] != env.w_first ||
        bw_write_at[$] != env.w_last)
      env.fail($sformatf("beat monitor disagrees with the memory model: R %0d beats %0d..%0d against %0d beats %0d..%0d, W %0d beats against %0d",
                         bw_read_at.size(), bw_read_at[0], bw_read_at[$], env.r_beats,
                         env.r_first, env.r_last, bw_write_at.size(), env.w_beats));

    read_pct = 100.0 * real'(env.r_beats) / real'(env.r_last - env.r_first + 1);
    write_pct = 100.0 * real'(env.w_beats) / real'(env.w_last - env.w_first + 1);
    read_middle = middle_pct(bw_read_at);
    write_middle = middle_pct(bw_write_at);
    $display("METRIC %s_read_pct %0.1f target 80", name, read_pct);
    $display("METRIC %s_write_pct %0.1f target 80", name, write_pct);
    $display("METRIC %s_read_middle_pct %0.1f", name, read_middle);
    $display("METRIC %s_write_middle_pct %0.1f", name, write_middle);

    finish();

    missed = "";
    if (read_pct < 80.0) missed = $sformatf("read %0.1f", read_pct);
    if (write_pct < 80.0)
      missed = {missed, missed == "" ? "" : ", ", $sformatf("write %0.1f", write_pct)};
    if (missed != "")
      env.fail($sformatf("copy bandwidth below the 80 percent target: %s percent", missed));
  endtask

  // ------------------------------------------------------------------
  // Tests

  // Frames handed out in first-touch order: source page k at F + 2k,
  // destination page k at F + 2k + 1
  task automatic test_copy_bw_interleaved();
    /*verilator no_inline_task*/
    bit [63:0] source;
    bit [63:0] destination;
    longint    base;
    longint    frames[$];
    prologue();
    copy_bases(source, destination);
    do base = random_frame();
    while (base + 2 * BW_PAGES > BW_FRAMES ||
           (base < BW_RESERVED_HIGH && base + 2 * BW_PAGES > BW_RESERVED_LOW));
    for (int k = 0; k < 2 * BW_PAGES; k++) frames.push_back(base + k);
    env.note($sformatf("source %h destination %h first frame %h", source, destination, 36'(base)));
    map_copy(source, destination, frames);
    copy_bw_run("copy_bw_interleaved", source, destination);
  endtask

  // Every page on a distinct frame drawn over the whole physical space
  task automatic test_copy_bw_scattered();
    /*verilator no_inline_task*/
    bit [63:0] source;
    bit [63:0] destination;
    longint    frames[$];
    string     text;
    prologue();
    copy_bases(source, destination);
    while (frames.size() < 2 * BW_PAGES) begin
      longint frame = random_frame();
      if (frame_free(frame, frames)) frames.push_back(frame);
    end
    text = $sformatf("source %h destination %h frames", source, destination);
    foreach (frames[k]) text = {text, $sformatf(" %s%h", k % 2 ? "d" : "s", 36'(frames[k]))};
    env.note(text);
    map_copy(source, destination, frames);
    copy_bw_run("copy_bw_scattered", source, destination);
  endtask

  // ------------------------------------------------------------------

  task automatic run_bw_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "copy_bw_interleaved": test_copy_bw_interleaved();
      "copy_bw_scattered": test_copy_bw_scattered();
      default: found = 1'b0;
    endcase
  endtask
