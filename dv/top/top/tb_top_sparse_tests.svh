// Masked strided, indexed and segment accesses with sparse masks

  // Every access gets a window of its own, with its element pages mapped
  // onto frames of a pool that nothing else uses
  localparam bit [63:0] VA_SPARSE = 64'h0000_0010_0000_0000;
  localparam bit [63:0] SPARSE_WINDOW = 64'h0000_0000_0400_0000;
  localparam bit [47:0] PA_SPARSE = 48'h0000_8800_0000;
  localparam int SPARSE_FRAMES = 16384;

  localparam int SPARSE_STRIDED = 0;
  localparam int SPARSE_INDEXED = 1;
  localparam int SPARSE_SEGMENT = 2;

  typedef struct {
    int            kind;
    bit            store;
    bit            ordered;
    bit            vm;
    int            eew;
    int            nf;
    int            sew;
    int            code;
    int            vl;
    int            vstart;
    int            vd;
    int            bytes;
    bit [63:0]     base;
    bit [63:0]     stride;
    bit [VLEN-1:0] mask;
    string         pattern;
  } sparse_access_t;

  int          sparse_window;
  int          sparse_frame;
  bit [VPN_W-1:0] sparse_mapped[$];
  // Sets keep int values on purpose. A bit-valued map looked up here, in a
  // file the runner compiles at -O0, gave the linker an unoptimized copy of
  // the memory model's map lookup, which doubled every top-level run.
  int          sparse_allowed[bit [PPN_W-1:0]];
  bit          sparse_watch;

  // Tally
  int sparse_accesses;
  int sparse_masked;
  int sparse_kinds[3];
  int sparse_stores;
  int sparse_with_vstart;
  int sparse_none_active;
  int sparse_holes;
  int sparse_fault_pages;
  int sparse_gap_faults;
  int sparse_misaligned;
  int sparse_late_first;
  int sparse_planned_traps;
  int sparse_long_gaps;

  // Bus requests onto frames that hold no element with its mask bit set
  always @(negedge clk) begin
    if (sparse_watch && rst_n) begin
      if (ar_valid && ar_ready) sparse_frame_check("read", ar.addr);
      if (aw_valid && aw_ready) sparse_frame_check("write", aw.addr);
    end
  end

  function automatic void sparse_frame_check(string channel, bit [PADDR_W-1:0] address);
    /*verilator no_inline_task*/
    bit [PPN_W-1:0] frame = address[PADDR_W-1:PAGE_OFFSET_W];
    if (address < PA_SPARSE || address >= PA_SPARSE + PADDR_W'(SPARSE_FRAMES * 4096)) return;
    if (!sparse_allowed.exists(frame))
      env.fail($sformatf("%s at %h, on a frame whose elements are all inactive", channel,
                         address));
  endfunction

  function automatic bit sparse_active(sparse_access_t a, int i);
    /*verilator no_inline_task*/
    return a.vm || a.mask[i];
  endfunction

  function automatic bit [63:0] sparse_va(sparse_access_t a, bit [63:0] offsets[$], int i,
                                          int f);
    /*verilator no_inline_task*/
    case (a.kind)
      SPARSE_STRIDED: return a.base + 64'(i) * a.stride + 64'(f * a.bytes);
      SPARSE_SEGMENT: return a.base + 64'(i * a.nf * a.bytes + f * a.bytes);
      default: return a.base + offsets[i] + 64'(f * a.bytes);
    endcase
  endfunction

  // Whole-register load, so the mask does not depend on vtype
  function automatic prog_item_t mask_whole_load(bit [VLEN-1:0] bits);
    /*verilator no_inline_task*/
    return vl_whole(1, 8, 0, mask_table(bits));
  endfunction

  // ------------------------------------------------------------------
  // Shape: kind, widths, vtype, vl and registers

  function automatic void sparse_shape(inout sparse_access_t a);
    /*verilator no_inline_task*/
    int  draw = env.rng.range(0, 99);
    bit  found = 1'b0;
    int  regs;
    a.kind = draw < 40 ? SPARSE_STRIDED : draw < 75 ? SPARSE_INDEXED : SPARSE_SEGMENT;
    a.store = env.rng.chance(45);
    a.ordered = env.rng.chance(50);
    a.vm = env.rng.chance(15);
    a.nf = a.kind == SPARSE_SEGMENT ? env.rng.range(2, 8) :
           env.rng.chance(50) ? 1 : env.rng.range(2, 8);

    // Only e8 at m8 reaches 512 elements, and we draw it often
    if (a.kind != SPARSE_SEGMENT && env.rng.chance(30)) begin
      a.nf = 1;
      a.eew = 8;
      a.sew = 8;
      a.code = 3;
      found = 1'b1;
    end
    for (int tries = 0; tries < 200 && !found; tries++) begin
      int emul;
      a.eew = EEWS[env.rng.range(0, 3)];
      a.sew = EEWS[env.rng.range(0, 3)];
      a.code = CODES[env.rng.range(0, 6)];
      if (!legal_config(a.sew, a.code)) continue;
      emul = lmul_eighths(a.code) * a.eew / a.sew;
      if (emul < 1 || emul > 64) continue;
      regs = data_regs(a.kind == SPARSE_INDEXED ? lmul_eighths(a.code) : emul);
      if (a.nf * regs > 8) continue;
      found = 1'b1;
    end
    if (!found) begin
      a.nf = a.kind == SPARSE_SEGMENT ? 2 : 1;
      a.eew = 8;
      a.sew = 8;
      a.code = 0;
    end

    a.bytes = a.kind == SPARSE_INDEXED ? a.sew / 8 : a.eew / 8;
    regs = data_regs(a.kind == SPARSE_INDEXED ? lmul_eighths(a.code) :
                     lmul_eighths(a.code) * a.eew / a.sew);
    a.vd = regs * env.rng.range(1, (24 - a.nf * regs) / regs);
    a.vl = env.rng.chance(35) ? vlmax(a.sew, a.code) : env.rng.range(1, vlmax(a.sew, a.code));
  endfunction

  // ------------------------------------------------------------------
  // Mask pattern and vstart

  function automatic void sparse_pattern(inout sparse_access_t a);
    /*verilator no_inline_task*/
    int vl = a.vl;
    int first = -1;
    int group = a.kind == SPARSE_INDEXED ? VLEN / a.eew : VLEN / a.bytes / 8;

    // Tail bits are random, as the access must not look at them
    for (int k = 0; k < VLEN; k += 64) a.mask[k+:64] = env.rng.next64();
    for (int i = 0; i < vl; i++) a.mask[i] = 1'b0;

    case (env.rng.range(0, 8))
      0: a.pattern = "none";
      1: begin
        a.mask[vl - 1] = 1'b1;
        a.pattern = "last only";
      end
      2: begin
        a.mask[0] = 1'b1;
        a.pattern = "first only";
      end
      3, 4: begin
        int gaps[8] = '{31, 32, 33, 63, 64, 65, 255, 511};
        int gap = gaps[env.rng.range(0, 7)];
        if (gap > vl - 1) gap = vl - 1;
        a.mask[gap] = 1'b1;
        a.pattern = $sformatf("one after %0d", gap);
        if (env.rng.chance(40)) begin
          for (int i = gap + 1; i < vl; i++) a.mask[i] = env.rng.chance(50);
          a.pattern = $sformatf("%0d clear, then random", gap);
        end
      end
      5: begin
        // Runs of zeros across mask-word and index-group boundaries
        int bounds[$];
        for (int bound = 8; bound <= 256; bound *= 2) bounds.push_back(bound);
        bounds.push_back(group);
        for (int i = 0; i < vl; i++) a.mask[i] = env.rng.chance(70);
        repeat (env.rng.range(1, 3)) begin
          int bound = env.rng.pick(bounds);
          int crossing = bound * env.rng.range(1, (vl - 1) / bound > 0 ? (vl - 1) / bound : 1);
          int start = crossing - env.rng.range(1, bound < 40 ? bound : 40);
          int length = env.rng.range(2, 200);
          for (int i = start < 0 ? 0 : start; i < start + length && i < vl; i++)
            a.mask[i] = 1'b0;
        end
        a.pattern = "zero runs";
      end
      6: begin
        int period = env.rng.chance(60) ? 2 : env.rng.range(3, 9);
        int phase = env.rng.range(0, period - 1);
        for (int i = 0; i < vl; i++) a.mask[i] = i % period == phase;
        a.pattern = $sformatf("one in %0d", period);
      end
      7: begin
        for (int i = 0; i < vl; i++) a.mask[i] = 1'b1;
        repeat (env.rng.range(0, 3)) a.mask[env.rng.range(0, vl - 1)] = 1'b0;
        a.pattern = "dense";
      end
      default: begin
        for (int i = 0; i < vl; i++) a.mask[i] = env.rng.chance(50);
        a.pattern = "random";
      end
    endcase
    if (a.vm) a.pattern = "unmasked";

    // vstart at random, on the first active element, or inside the leading gap
    for (int i = 0; i < vl && first < 0; i++) if (sparse_active(a, i)) first = i;
    a.vstart = 0;
    if (env.rng.chance(30)) begin
      case (env.rng.range(0, 5))
        0, 1: a.vstart = env.rng.range(1, vl - 1);
        2: a.vstart = first;
        3: a.vstart = first > 1 ? env.rng.range(1, first - 1) : 0;
        4: a.vstart = env.rng.range(1, vl - 1) / 2;
        default: a.vstart = env.rng.chance(50) ? vl : env.rng.range(1, vl - 1);
      endcase
      if (a.vstart < 0) a.vstart = 0;
      if (a.vstart > VLEN - 1) a.vstart = VLEN - 1;
    end
  endfunction

  // ------------------------------------------------------------------
  // Addresses

  function automatic int sparse_first(sparse_access_t a);
    /*verilator no_inline_task*/
    for (int i = a.vstart; i < a.vl; i++) if (sparse_active(a, i)) return i;
    return -1;
  endfunction

  function automatic int sparse_count(sparse_access_t a);
    /*verilator no_inline_task*/
    int count = 0;
    for (int i = a.vstart; i < a.vl; i++) count += int'(sparse_active(a, i));
    return count;
  endfunction

  function automatic void sparse_strided(inout sparse_access_t a, input bit [63:0] middle);
    /*verilator no_inline_task*/
    int        bytes = a.bytes;
    int        segment = a.nf * bytes;
    int        first = sparse_first(a);
    bit [63:0] stride;
    case (env.rng.range(0, 5))
      0: stride = 64'd0;
      1: stride = 64'(segment * env.rng.range(1, 4));
      2: stride = 64'(4096 + bytes * env.rng.range(0, 8));
      3: stride = 64'(env.rng.range(8192 / bytes, 65536 / bytes) * bytes);
      4: stride = 64'(64 * env.rng.range(1, 16));
      default: stride = 64'(4096 / (2 << env.rng.range(0, 2)) / bytes * bytes);
    endcase
    if (stride < 64'(segment) && stride != 0) stride = 64'(segment);

    // Stores need elements apart, and a zero stride only with one element
    if (a.store && stride == 0 && sparse_count(a) > 1) stride = 64'(segment);
    if (env.rng.chance(40)) stride = -stride;
    a.stride = stride;

    // The first active element sometimes starts a page of its own
    if (first > 0 && stride != 0 && env.rng.chance(40)) begin
      bit [63:0] first_va = $signed(stride) > 0 ? middle : middle - 64'(segment);
      a.base = first_va - 64'(first) * stride;
    end else begin
      a.base = middle + 64'(env.rng.range(0, 4095) / bytes * bytes);
    end
    if (bytes > 1 && env.rng.chance(5)) a.base += 64'(env.rng.range(1, bytes - 1));
  endfunction

  function automatic void sparse_segment(inout sparse_access_t a, input bit [63:0] middle);
    /*verilator no_inline_task*/
    int segment = a.nf * a.bytes;
    int first = sparse_first(a);
    if (first > 0 && env.rng.chance(50)) a.base = middle - 64'(first * segment);
    else a.base = middle - 64'(env.rng.range(0, a.vl * segment) / a.bytes * a.bytes);
    if (a.bytes > 1 && env.rng.chance(5)) a.base += 64'(env.rng.range(1, a.bytes - 1));
  endfunction

  // Offsets of every element below vl. Unordered stores get disjoint
  // segments for their active elements, because their order is not defined.
  function automatic void sparse_indexed(inout sparse_access_t a, input bit [63:0] middle,
                                         output bit [63:0] offsets[$]);
    /*verilator no_inline_task*/
    int        step = a.nf * a.bytes;
    longint    span;
    bit        apart = env.rng.chance(40);
    bit        below = a.eew == 64 && env.rng.chance(20);
    int        taken[longint];
    bit        active_parity = env.rng.chance(50);
    offsets.delete();
    case (a.eew)
      8: begin
        span = 256;
        a.base = middle - 64'(env.rng.range(0, 255) / a.bytes * a.bytes);
      end
      16: begin
        span = 65536;
        a.base = middle - 64'(env.rng.range(0, 65535) / a.bytes * a.bytes);
      end
      default: begin
        span = 64 * 4096;
        a.base = middle + 64'(env.rng.range(0, 4095) / a.bytes * a.bytes);
      end
    endcase
    if (a.store && !a.ordered && longint'(sparse_count(a)) * 2 > (span - step) / step)
      a.ordered = 1'b1;

    for (int i = 0; i < a.vl; i++) begin
      bit        active = sparse_active(a, i) && i >= a.vstart;
      bit        distinct = active && a.store && !a.ordered;
      longint    slots = (span - step) / step + 1;
      longint    slot;
      bit [63:0] offset;
      for (int tries = 0; tries < 40; tries++) begin
        bit [63:0] va;
        slot = longint'(env.rng.next64() % 64'(slots));
        if (distinct) offset = 64'(slot * step);
        else offset = (env.rng.next64() % 64'(span - step + 1)) / 64'(a.bytes) * 64'(a.bytes);
        if (below) offset -= 64'(span / 2);
        va = a.base + offset;

        // Active and inactive elements on pages of alternate parity
        if (apart && tries < 30 && va[PAGE_OFFSET_W] != (active ? active_parity : !active_parity))
          continue;
        if (!distinct || !taken.exists(slot)) break;
      end

      // A free slot exists, as at most half of them are taken
      if (distinct) begin
        while (taken.exists(slot)) slot = (slot + 1) % slots;
        offset = 64'(slot * step);
        if (below) offset -= 64'(span / 2);
        taken[slot] = 1;
      end
      offsets.push_back(offset);
    end
  endfunction

  // ------------------------------------------------------------------
  // Pages and faults. Pages of active elements are mapped, and most pages
  // that hold only inactive elements are not, or answer with an access fault.

  function automatic void sparse_pages(inout sparse_access_t a, input bit [63:0] offsets[$]);
    /*verilator no_inline_task*/
    int         role[bit [VPN_W-1:0]];
    bit [VPN_W-1:0] vpn;
    bit [VPN_W-1:0] target_vpn;
    bit         misaligned = a.kind != SPARSE_INDEXED && a.base % 64'(a.bytes) != 0;
    int         first = sparse_first(a);
    int         target = -1;
    int         target_field = 0;
    int         run = 0;
    int         longest = 0;

    // Roles: 1 inactive, 2 active below vstart, 3 active
    for (int i = 0; i < a.vl; i++) begin
      for (int f = 0; f < a.nf; f++) begin
        bit [63:0] va = sparse_va(a, offsets, i, f);
        bit [63:0] last = va + 64'(a.bytes - 1);
        int        value = !sparse_active(a, i) ? 1 : i < a.vstart ? 2 : 3;
        if (!role.exists(va[63:PAGE_OFFSET_W]) || role[va[63:PAGE_OFFSET_W]] < value)
          role[va[63:PAGE_OFFSET_W]] = value;
        if (!role.exists(last[63:PAGE_OFFSET_W]) || role[last[63:PAGE_OFFSET_W]] < value)
          role[last[63:PAGE_OFFSET_W]] = value;
      end
    end

    // Fault target: the active element after the longest run of inactive
    // ones, on a page that no earlier active field element uses
    if (a.vm) begin
      if (a.vstart < a.vl) target = env.rng.range(a.vstart, a.vl - 1);
    end else begin
      for (int i = a.vstart; i < a.vl; i++) begin
        if (!sparse_active(a, i)) begin
          run++;
        end else begin
          if (run > longest) begin
            longest = run;
            target = i;
          end
          run = 0;
        end
      end
    end
    if (target >= 0 && !misaligned && env.rng.chance(35)) begin
      bit clash = 1'b0;
      target_field = env.rng.chance(60) ? 0 : env.rng.range(0, a.nf - 1);
      target_vpn = sparse_va(a, offsets, target, target_field) >> PAGE_OFFSET_W;
      for (int i = a.vstart; i <= target && !clash; i++) begin
        if (!sparse_active(a, i)) continue;
        for (int f = 0; f < (i == target ? target_field : a.nf); f++) begin
          bit [63:0] va = sparse_va(a, offsets, i, f);
          bit [63:0] last = va + 64'(a.bytes - 1);
          if (va[63:PAGE_OFFSET_W] == target_vpn || last[63:PAGE_OFFSET_W] == target_vpn)
            clash = 1'b1;
        end
      end
      if (clash) target = -1;
    end else begin
      target = -1;
    end

    // Map, fill and tally
    if (role.first(vpn)) do begin
      bit [63:0]  va = {vpn, 12'h000};
      bit [47:0]  frame = PA_SPARSE + 48'(sparse_frame * 4096);
      if (target >= 0 && vpn == target_vpn) begin
        if (env.rng.chance(70)) env.unmap(va);
        else env.map(va, frame, 1'b0, TLB_ACCESS_FAULT);
        if (a.vm) sparse_fault_pages++;
        else sparse_gap_faults++;
      end else if (role[vpn] == 3 || env.rng.chance(40)) begin
        // Only inactive elements are promised to stay untouched, so frames
        // under active elements below vstart are let pass
        env.map(va, frame);
        if (role[vpn] >= 2) sparse_allowed[frame[47:12]] = 1;
      end else if (env.rng.chance(75)) begin
        env.unmap(va);
        sparse_holes++;
      end else begin
        env.map(va, frame, 1'b0, TLB_ACCESS_FAULT);
        sparse_holes++;
      end
      sparse_mapped.push_back(vpn);
      sparse_frame = (sparse_frame + 1) % SPARSE_FRAMES;
    end while (role.next(vpn));

    // Loads get random bytes under their active elements. Stores need none,
    // because a stray write differs from the model's memory anyway.
    if (!a.store) begin
      for (int i = a.vstart; i < a.vl; i++) begin
        if (!sparse_active(a, i)) continue;
        for (int f = 0; f < a.nf; f++) begin
          bit [63:0] va = sparse_va(a, offsets, i, f);
          for (int b = 0; b < a.bytes; b++) begin
            bit [63:0] byte_va = va + 64'(b);
            if (env.model.pages.exists(byte_va[63:PAGE_OFFSET_W]))
              env.poke(env.phys(byte_va), 8'(env.rng.next()));
          end
        end
      end
    end

    if (first >= 0) begin
      bit [63:0] first_va = sparse_va(a, offsets, first, 0);
      bit [63:0] base_va = sparse_va(a, offsets, 0, 0);
      if (first_va[63:PAGE_OFFSET_W] != base_va[63:PAGE_OFFSET_W]) sparse_late_first++;
      if (first - a.vstart >= 31) sparse_long_gaps++;
      if (misaligned) begin
        sparse_misaligned++;
        sparse_planned_traps++;
      end
    end else begin
      sparse_none_active++;
    end
    if (target >= 0) sparse_planned_traps++;
  endfunction

  // ------------------------------------------------------------------
  // One access with its setup: vtype, index group, mask and vstart

  function automatic void sparse_access();
    /*verilator no_inline_task*/
    sparse_access_t a;
    bit [63:0]      offsets[$];
    bit [63:0]      middle = VA_SPARSE + 64'(sparse_window) * SPARSE_WINDOW + SPARSE_WINDOW / 2;
    prog_item_t     item;
    sparse_window++;

    sparse_shape(a);
    sparse_pattern(a);
    case (a.kind)
      SPARSE_STRIDED: sparse_strided(a, middle);
      SPARSE_SEGMENT: sparse_segment(a, middle);
      default: sparse_indexed(a, middle, offsets);
    endcase
    sparse_pages(a, offsets);

    set_config(a.vl, a.sew, a.code, env.rng.chance(50), env.rng.chance(50));
    if (a.kind == SPARSE_INDEXED) env.add(index_load(24, a.eew, offsets));
    if (!a.vm) env.add(mask_whole_load(a.mask));
    if (a.vstart != 0) env.add(csrw(CSR_VSTART, 64'(a.vstart)));
    case (a.kind)
      SPARSE_STRIDED: item = strided(a.store, a.eew, a.nf, a.vd, a.base, a.stride, a.vm);
      SPARSE_SEGMENT: item = segment(a.store, a.eew, a.nf, a.vd, a.base, a.vm);
      default: item = indexed(a.store, a.ordered, a.eew, a.nf, a.vd, a.base, 24, a.vm);
    endcase
    item.text = $sformatf("%s [vl %0d vstart %0d, %s]", item.text, a.vl, a.vstart, a.pattern);
    env.add(item);

    sparse_accesses++;
    sparse_kinds[a.kind]++;
    sparse_masked += int'(!a.vm);
    sparse_stores += int'(a.store);
    sparse_with_vstart += int'(a.vstart != 0);
  endfunction

  task automatic test_mem_sparse();
    /*verilator no_inline_task*/
    int count;
    int traps;
    if (!$value$plusargs("accesses=%d", count)) count = 120;
    prologue();
    map_index_pages();
    env.irq_per_10k = 10;
    env.tlb_lat_max = 20;
    env.mem_lat_min = 10;
    env.mem_lat_max = 60;
    env.ar_ready_pct = env.rng.range(40, 100);
    env.aw_ready_pct = env.rng.range(40, 100);
    env.w_ready_pct = env.rng.range(40, 100);
    env.tlb_ready_pct = env.rng.range(50, 100);
    run_program();

    // Rounds of a few accesses in flight together, each round on fresh
    // windows and frames, then a full compare
    sparse_watch = 1'b1;
    while (sparse_accesses < count) begin
      foreach (sparse_mapped[k]) env.unmap({sparse_mapped[k], 12'h000});
      sparse_mapped.delete();
      sparse_allowed.delete();
      sparse_frame = 0;
      index_used = 0;
      repeat (env.rng.range(1, 4)) begin
        if (env.rng.chance(25)) env.add(random_alu());
        sparse_access();
      end
      add_check();
      run_program();
    end
    sparse_watch = 1'b0;
    finish();

    traps = env.traps - env.illegal_traps;
    env.note($sformatf("%0d accesses (%0d strided, %0d indexed, %0d unit-stride segment), %0d masked, %0d stores, %0d with vstart",
                       sparse_accesses, sparse_kinds[SPARSE_STRIDED], sparse_kinds[SPARSE_INDEXED],
                       sparse_kinds[SPARSE_SEGMENT], sparse_masked, sparse_stores,
                       sparse_with_vstart));
    env.note($sformatf("%0d with no active element, %0d with a leading gap of 31 or more, %0d with the first active element off the base page",
                       sparse_none_active, sparse_long_gaps, sparse_late_first));
    env.note($sformatf("%0d holes under inactive elements, faulting pages under %0d first active elements after a gap and %0d unmasked elements, %0d misaligned, %0d traps of %0d planned, %0d kills",
                       sparse_holes, sparse_gap_faults, sparse_fault_pages, sparse_misaligned,
                       traps, sparse_planned_traps, env.kills));
    if (traps != sparse_planned_traps)
      env.fail($sformatf("%0d memory traps, %0d planned", traps, sparse_planned_traps));
  endtask

  task automatic run_sparse_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "mem_sparse": test_mem_sparse();
      default: found = 1'b0;
    endcase
  endtask
