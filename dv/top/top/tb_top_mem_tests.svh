// Strided, indexed and segment access tests of tb_top, reached from run_test
// for names it does not know

  // ------------------------------------------------------------------
  // Encoders

  // nf counts fields (1 to 8); stride goes in x11, the base in x10
  function automatic prog_item_t mem_item(bit store, mop_e mop, int eew, int nf, int vd,
                                          bit [63:0] base, bit [63:0] stride = '0,
                                          int vs2 = 0, bit vm = 1'b1, bit ff = 1'b0);
    /*verilator no_inline_task*/
    bit [4:0] field;
    string    name;
    string    seg = nf > 1 ? $sformatf("seg%0d", nf) : "";
    string    operand;
    bit [31:0] insn;
    case (mop)
      MOP_UNIT: begin
        field = ff ? LUMOP_FF : LUMOP_UNIT;
        name = $sformatf("v%s%se%0d%s.v", store ? "s" : "l", nf > 1 ? seg : "", eew,
                         ff ? "ff" : "");
        operand = "";
      end
      MOP_STRIDED: begin
        field = X_A1;
        name = $sformatf("v%ss%se%0d.v", store ? "s" : "l", seg, eew);
        operand = $sformatf(", x11=%0d", $signed(stride));
      end
      default: begin
        field = 5'(vs2);
        name = $sformatf("v%s%sx%sei%0d.v", store ? "s" : "l", mop == MOP_INDEX_O ? "o" : "u",
                         seg, eew);
        operand = $sformatf(", v%0d", vs2);
      end
    endcase
    insn = {3'(nf - 1), 1'b0, 2'(mop), vm, field, X_A0, width_code(eew), 5'(vd),
            store ? OP_STORE_FP : OP_LOAD_FP};
    return vec_item(insn, base, stride, $sformatf("%s v%0d, (x10=%h)%s%s", name, vd, base,
                                                  operand, mask_text(vm)));
  endfunction

  function automatic prog_item_t strided(bit store, int eew, int nf, int vd, bit [63:0] base,
                                         bit [63:0] stride, bit vm = 1'b1);
    /*verilator no_inline_task*/
    return mem_item(store, MOP_STRIDED, eew, nf, vd, base, stride, 0, vm);
  endfunction

  function automatic prog_item_t indexed(bit store, bit ordered, int index_eew, int nf, int vd,
                                         bit [63:0] base, int vs2, bit vm = 1'b1);
    /*verilator no_inline_task*/
    return mem_item(store, ordered ? MOP_INDEX_O : MOP_INDEX_U, index_eew, nf, vd, base, '0,
                    vs2, vm);
  endfunction

  function automatic prog_item_t segment(bit store, int eew, int nf, int vd, bit [63:0] base,
                                         bit vm = 1'b1, bit ff = 1'b0);
    /*verilator no_inline_task*/
    return mem_item(store, MOP_UNIT, eew, nf, vd, base, '0, 0, vm, ff);
  endfunction

  // ------------------------------------------------------------------
  // Index tables. Each table has its own bytes on pages of its own, written
  // before the program runs, and is loaded into the index group by a vle
  // under the current vtype.

  localparam bit [63:0] VA_INDEX = 64'h0000_0000_7000_0000;
  localparam bit [47:0] PA_INDEX = 48'h0000_8300_0000;
  localparam int INDEX_PAGES = 256;
  int index_used;

  function automatic void map_index_pages();
    /*verilator no_inline_task*/
    for (int p = 0; p < INDEX_PAGES; p++)
      env.map(VA_INDEX + 64'(p * 4096), PA_INDEX + 48'(p * 4096));
    index_used = 0;
  endfunction

  // The table is written at once and the returned load reads it back
  function automatic prog_item_t index_load(int vs2, int index_eew, bit [63:0] values[$]);
    /*verilator no_inline_task*/
    int bytes = index_eew / 8;
    bit [63:0] table_va;
    if (index_used + values.size() * bytes > INDEX_PAGES * 4096) index_used = 0;
    foreach (values[k])
      for (int b = 0; b < bytes; b++)
        env.poke(PA_INDEX + 48'(index_used + k * bytes + b), values[k][8*b+:8]);
    table_va = VA_INDEX + 64'(index_used);
    index_used += (values.size() * bytes + 63) / 64 * 64;
    return vload(index_eew, vs2, table_va);
  endfunction

  function automatic void load_index(int vs2, int index_eew, bit [63:0] values[$]);
    /*verilator no_inline_task*/
    env.add(index_load(vs2, index_eew, values));
  endfunction

  // count offsets below window, multiples of step; distinct ones where the
  // window allows, repeating after that
  function automatic void index_values(output bit [63:0] values[$], input int count,
                                       int window, int step, bit distinct);
    /*verilator no_inline_task*/
    int slots = window / step;
    int pool[$];
    values.delete();
    if (slots < 1) slots = 1;
    for (int k = 0; k < count; k++) begin
      int slot;
      if (distinct) begin
        if (pool.size() == 0) for (int s = 0; s < slots; s++) pool.push_back(s);
        slot = env.rng.range(0, pool.size() - 1);
        values.push_back(64'(pool[slot] * step));
        pool.delete(slot);
      end else begin
        values.push_back(64'(env.rng.range(0, slots - 1) * step));
      end
    end
  endfunction

  function automatic int elem_limit(int window, int step);
    /*verilator no_inline_task*/
    return window / step;
  endfunction

  // Register dump and compare, with vstart 0
  function automatic void add_check();
    /*verilator no_inline_task*/
    for (int r = 0; r < 32; r += 8) env.add(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
    env.add(ctl_item(IT_CHECK));
  endfunction

  function automatic int data_regs(int emul_eighths);
    /*verilator no_inline_task*/
    return emul_eighths < 8 ? 1 : emul_eighths / 8;
  endfunction

  function automatic bit [63:0] data_base(int first_page, int last_page, int align);
    /*verilator no_inline_task*/
    bit [63:0] offset = 64'(env.rng.range(first_page, last_page) * 4096 +
                            env.rng.range(0, 4095));
    return VA_DATA + (offset & ~64'(align - 1));
  endfunction

  // ------------------------------------------------------------------
  // AXI monitor: reads and writes in flight, order of the read addresses
  // of one watched access, and request rates

  bit        axi_watch;
  int        reads_open;
  int        writes_open;
  int        max_reads_open;
  int        order_errors;
  bit [47:0] order_expect[$];
  int        order_next;
  longint    ar_count;
  longint    aw_count;
  longint    ar_open;
  longint    aw_open;
  longint    ar_open_at_last;
  longint    aw_open_at_last;
  longint    ar_first_at;
  longint    aw_first_at;
  bit        order_watch;
  bit [42:0] order_beat;

  function automatic void axi_watch_start(bit check_order);
    /*verilator no_inline_task*/
    axi_watch = 1'b1;
    order_watch = check_order;
    max_reads_open = 0;
    order_errors = 0;
    order_next = 0;
    ar_count = 0;
    aw_count = 0;
    ar_open = 0;
    aw_open = 0;
    ar_open_at_last = 0;
    aw_open_at_last = 0;
    ar_first_at = -1;
    aw_first_at = -1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      reads_open = 0;
      writes_open = 0;
    end else begin
      bit ar_fire;
      bit r_done;
      bit aw_fire;
      bit b_done;
      ar_fire = ar_valid && ar_ready;
      r_done = r_valid && r_ready && r.last;
      aw_fire = aw_valid && aw_ready;
      b_done = b_valid && b_ready;

      if (axi_watch) begin
        // Open cycles: the bus takes a request and the read ids or write
        // slots are not all in use
        if (ar_first_at >= 0 && ar_ready && reads_open < AXI_MAX_READS) ar_open++;
        if (aw_first_at >= 0 && aw_ready && writes_open < AXI_MAX_WRITES) aw_open++;
        if (ar_fire) begin
          if (ar_first_at < 0) begin
            ar_first_at = env.cycle;
            ar_open = 1;
          end
          ar_count++;
          ar_open_at_last = ar_open;
          if (order_watch) begin
            if (reads_open - int'(r_done) > 0) begin
              order_errors++;
              if (order_errors <= 4)
                env.note($sformatf("ordered read at %h issued with %0d reads in flight", ar.addr,
                                   reads_open));
            end
            // Fields sharing the previous read's beat may have come with it
            while (order_next > 0 && order_next < order_expect.size() &&
                   ar.addr[47:5] != order_expect[order_next][47:5] &&
                   order_expect[order_next][47:5] == order_beat)
              order_next++;
            if (order_next < order_expect.size() &&
                ar.addr[47:5] != order_expect[order_next][47:5]) begin
              order_errors++;
              if (order_errors <= 4)
                env.note($sformatf("ordered read %0d at %h, element address %h expected",
                                   order_next, ar.addr, order_expect[order_next]));
            end
            order_next++;
            order_beat = ar.addr[47:5];
          end
        end
        if (aw_fire) begin
          if (aw_first_at < 0) begin
            aw_first_at = env.cycle;
            aw_open = 1;
          end
          aw_count++;
          aw_open_at_last = aw_open;
        end
      end

      reads_open += int'(ar_fire) - int'(r_done);
      writes_open += int'(aw_fire) - int'(b_done);
      if (reads_open > max_reads_open) max_reads_open = reads_open;
    end
  end

  // ------------------------------------------------------------------
  // Directed tests per kind

  localparam int EEWS[4] = '{8, 16, 32, 64};
  localparam int CODES[7] = '{5, 6, 7, 0, 1, 2, 3};

  // A vtype at which EEW eew gives EMUL emul_eighths within 1/8 to 8
  function automatic bit pick_vtype(int eew, output int sew, output int code,
                                    output int emul_eighths);
    /*verilator no_inline_task*/
    repeat (50) begin
      sew = EEWS[env.rng.range(0, 3)];
      code = CODES[env.rng.range(0, 6)];
      emul_eighths = lmul_eighths(code) * eew / sew;
      if (legal_config(sew, code) && emul_eighths >= 1 && emul_eighths <= 64) return 1'b1;
    end
    return 1'b0;
  endfunction

  // vlse and vsse: zero, element-sized, negative, page-sized, odd and
  // misaligned strides at every EEW
  task automatic test_mem_strided();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    foreach (EEWS[e]) begin
      int eew = EEWS[e];
      int bytes = eew / 8;
      repeat (3) begin
        int sew;
        int code;
        int emul;
        int group;
        int vd;
        bit [63:0] strides[$];
        if (!pick_vtype(eew, sew, code, emul)) continue;
        set_config(env.rng.range(1, vlmax(sew, code)), sew, code);
        group = data_regs(emul);
        vd = group * env.rng.range(1, 32 / group - 1);
        strides = '{64'd0, 64'(bytes), -64'(bytes), 64'(3 * bytes), -64'(5 * bytes),
                    64'(4096 + bytes), -64'(4096 + 2 * bytes), 64'(bytes + 1), 64'd7};
        foreach (strides[k]) begin
          bit [63:0] base = data_base(10, 20, bytes);
          env.add(strided(1'b0, eew, 1, vd, base, strides[k]));
          env.add(strided(1'b0, eew, 1, vd, base + 64'h40, strides[k], 1'b0));
          if (strides[k] != 0) begin
            env.add(strided(1'b1, eew, 1, vd, base + 64'h2000, strides[k]));
            env.add(strided(1'b1, eew, 1, vd, base + 64'h3000, strides[k], 1'b0));
          end
        end

        // Equal elements make a zero-stride store exact
        if (sew == eew) begin
          env.add(vmv_vx(vd, env.rng.next64()));
          env.add(strided(1'b1, eew, 1, vd, data_base(4, 8, bytes), 64'd0));
        end
        add_check();
      end
    end

    // Misaligned base, and strides onto the missing and access-fault pages
    set_config(16, 32, 0);
    env.add(strided(1'b0, 32, 1, 8, VA_DATA + 64'h102, 64'd8));
    env.add(strided(1'b1, 64, 1, 8, VA_DATA + 64'h100, 64'd12));
    env.add(strided(1'b0, 16, 1, 8, VA_HOLE + 64'h800, 64'h200));
    env.add(strided(1'b1, 32, 1, 8, VA_HOLE + 64'h1400, -64'h100));
    env.add(strided(1'b0, 64, 1, 8, VA_HOLE + 64'h2000 + 64'h800, -64'h100, 1'b0));
    add_check();
    finish();
  endtask

  // Every index EEW at every SEW, ordered and unordered, masked
  task automatic test_mem_indexed();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    map_index_pages();
    foreach (EEWS[i]) begin
      foreach (EEWS[s]) begin
        int index_eew = EEWS[i];
        int sew = EEWS[s];
        int bytes = sew / 8;
        int window = index_eew == 8 ? 256 : 3 * 4096;
        int code;
        int vl;
        int data_group;
        bit [63:0] values[$];
        bit [63:0] base = VA_DATA + 64'(env.rng.range(8, 16) * 4096);
        int tries = 0;
        do begin
          code = CODES[env.rng.range(0, 6)];
          tries++;
        end while (tries < 50 && !(legal_config(sew, code) &&
                                   lmul_eighths(code) * index_eew / sew >= 1 &&
                                   lmul_eighths(code) * index_eew / sew <= 64));
        if (tries >= 50) continue;
        vl = env.rng.range(1, vlmax(sew, code));
        set_config(vl, sew, code);
        data_group = data_regs(lmul_eighths(code));

        // Distinct offsets, so the unordered store is exact
        index_values(values, vl, window, bytes, 1'b1);
        load_index(24, index_eew, values);
        env.add(indexed(1'b0, 1'b0, index_eew, 1, 8, base, 24));
        env.add(indexed(1'b0, 1'b1, index_eew, 1, 16, base, 24, 1'b0));
        if (vl <= elem_limit(window, bytes))
          env.add(indexed(1'b1, 1'b0, index_eew, 1, 8, base + 64'h4000, 24));
        env.add(indexed(1'b1, 1'b1, index_eew, 1, 16, base + 64'h4000, 24, 1'b0));

        // Repeated offsets: the ordered store leaves the highest element
        index_values(values, vl, 64, bytes, 1'b0);
        load_index(24, index_eew, values);
        env.add(indexed(1'b1, 1'b1, index_eew, 1, 8, base + 64'h5000, 24));
        env.add(indexed(1'b0, 1'b0, index_eew, 1, 16, base + 64'h5000, 24, 1'b0));

        // Destination on its own index group, legal where the widths agree
        if (index_eew == sew) begin
          index_values(values, vl, window, bytes, 1'b0);
          load_index(8, index_eew, values);
          env.add(indexed(1'b0, 1'b1, index_eew, 1, 8, base, 8));
        end
        add_check();
      end
    end

    // Offsets are zero-extended and wrap at 64 bits
    set_config(4, 64, 0);
    load_index(24, 64, '{64'hffff_ffff_ffff_fff8, 64'hffff_ffff_ffff_f000, 64'h8, 64'h10});
    env.add(indexed(1'b0, 1'b1, 64, 1, 8, VA_DATA + 64'h4000, 24));
    env.add(indexed(1'b1, 1'b1, 64, 1, 8, VA_DATA + 64'h6000, 24));
    set_config(4, 32, 0);
    load_index(24, 32, '{64'h40, 64'hffff_ff00, 64'h0, 64'h0});
    env.add(indexed(1'b0, 1'b0, 32, 1, 8, VA_DATA + 64'h4000, 24));
    set_config(8, 64, 0);
    load_index(24, 16, '{64'hfff8, 64'h0, 64'h8, 64'h10, 64'h18, 64'h20, 64'h28, 64'h30});
    env.add(indexed(1'b0, 1'b0, 16, 1, 8, VA_DATA + 64'h4000, 24));
    add_check();
    finish();
  endtask

  // One segment access of every form at nf fields, data EEW eew
  function automatic void segment_set(int nf, int eew);
    /*verilator no_inline_task*/
    int sew;
    int code;
    int emul;
    int regs;
    int vd;
    int bytes = eew / 8;
    int vl;
    int seg_bytes = nf * bytes;
    bit [63:0] base;
    bit [63:0] stride;
    int tries = 0;
    do begin
      tries++;
      if (!pick_vtype(eew, sew, code, emul)) return;
      regs = data_regs(emul);
    end while (nf * regs > 8 && tries < 50);
    if (nf * regs > 8) return;
    vl = env.rng.chance(30) ? vlmax(sew, code) : env.rng.range(1, vlmax(sew, code));
    set_config(vl, sew, code);
    vd = regs * env.rng.range(1, (32 - nf * regs) / regs);

    base = data_base(8, 14, bytes);
    env.add(segment(1'b0, eew, nf, vd, base));
    env.add(segment(1'b0, eew, nf, vd, base + 64'h100, 1'b0));
    env.add(segment(1'b1, eew, nf, vd, base + 64'h6000));
    env.add(segment(1'b1, eew, nf, vd, base + 64'h6100, 1'b0));
    env.add(segment(1'b0, eew, nf, vd, base + 64'h200, env.rng.chance(50), 1'b1));
    env.add(csrr(CSR_VL));

    // Strides at least a segment apart for stores, anything for loads
    stride = 64'(seg_bytes * env.rng.range(1, 4));
    if (env.rng.chance(50)) stride = -stride;
    env.add(strided(1'b0, eew, nf, vd, base + 64'h800, 64'(bytes * env.rng.range(-3, 3))));
    env.add(strided(1'b0, eew, nf, vd, base + 64'h800, stride, 1'b0));
    env.add(strided(1'b1, eew, nf, vd, base + 64'h7000, stride));
    env.add(strided(1'b1, eew, nf, vd, base + 64'h7800, stride + stride, 1'b0));
  endfunction

  // Indexed segments, data at SEW, index group clear of the fields
  function automatic void segment_indexed_set(int nf);
    /*verilator no_inline_task*/
    int sew;
    int code;
    int index_eew;
    int regs;
    int vd;
    int vs2;
    int vl;
    int step;
    int window;
    bit [63:0] values[$];
    bit [63:0] base = VA_DATA + 64'(env.rng.range(8, 14) * 4096);
    int tries = 0;
    do begin
      tries++;
      sew = EEWS[env.rng.range(0, 3)];
      code = CODES[env.rng.range(0, 6)];
      index_eew = EEWS[env.rng.range(0, 3)];
      regs = data_regs(lmul_eighths(code));
    end while (tries < 100 && !(legal_config(sew, code) && nf * regs <= 8 &&
                                lmul_eighths(code) * index_eew / sew >= 1 &&
                                lmul_eighths(code) * index_eew / sew <= 64));
    if (tries >= 100) return;
    vl = env.rng.range(1, vlmax(sew, code));
    set_config(vl, sew, code);
    vd = env.rng.chance(50) ? 8 : 16;
    vs2 = 24;
    step = nf * sew / 8;
    window = index_eew == 8 ? 256 : 4 * 4096;
    index_values(values, vl, window, step, 1'b1);
    load_index(vs2, index_eew, values);
    env.add(indexed(1'b0, 1'b0, index_eew, nf, vd, base, vs2));
    env.add(indexed(1'b0, 1'b1, index_eew, nf, vd, base, vs2, 1'b0));
    if (vl <= elem_limit(window, step))
      env.add(indexed(1'b1, 1'b0, index_eew, nf, vd, base + 64'h6000, vs2, 1'b0));
    env.add(indexed(1'b1, 1'b1, index_eew, nf, vd, base + 64'h6000, vs2));
  endfunction

  task automatic test_mem_segment();
    /*verilator no_inline_task*/
    prologue();
    random_map(1'b1);
    map_index_pages();
    for (int nf = 2; nf <= 8; nf++) begin
      foreach (EEWS[e]) segment_set(nf, EEWS[e]);
      repeat (3) segment_indexed_set(nf);
      add_check();
    end
    finish();
  endtask

  // ------------------------------------------------------------------
  // Faults at exact elements and fields

  // VA_HOLE page 1 is missing, pages 3 and 5 answer with an access fault
  // and the even pages are mapped
  function automatic void fault_map();
    /*verilator no_inline_task*/
    env.map(VA_HOLE, PA_DATA + 48'h8000);
    env.unmap(VA_HOLE + 64'h1000);
    env.map(VA_HOLE + 64'h2000, PA_DATA + 48'ha000);
    env.map(VA_HOLE + 64'h3000, PA_DATA + 48'hb000, 1'b0, TLB_ACCESS_FAULT);
    env.map(VA_HOLE + 64'h4000, PA_DATA + 48'hc000);
    env.map(VA_HOLE + 64'h5000, PA_DATA + 48'hd000, 1'b0, TLB_ACCESS_FAULT);
    env.map(VA_HOLE + 64'h6000, PA_DATA + 48'he000);
  endfunction

  // Every kind faulting at a chosen element and field; the handler skips
  // and clears vstart, then the registers and memory are compared
  function automatic void fault_cases(bit [63:0] page);
    /*verilator no_inline_task*/
    bit [63:0] values[$];

    // vlse32: stride 1 KiB, element 5 is the first on the page
    set_config(16, 32, 0);
    env.add(strided(1'b0, 32, 1, 8, page - 64'd5 * 1024, 64'd1024));
    add_check();
    env.add(strided(1'b1, 32, 1, 9, page - 64'd5 * 1024 + 64'h10, 64'd1024));
    add_check();

    // Negative stride into the page from above
    env.add(strided(1'b0, 32, 1, 10, page + 64'h1000 + 64'd3 * 1024, -64'd1024));
    add_check();

    // vlsseg4e16: 40-byte stride, element 7 field 2 is the first on the page
    set_config(16, 16, 0);
    env.add(strided(1'b0, 16, 4, 8, page - 64'd284, 64'd40));
    add_check();
    env.add(strided(1'b1, 16, 4, 12, page - 64'd284, 64'd40, 1'b0));
    add_check();

    // vlseg8e64: element 3 field 3
    set_config(8, 64, 0);
    env.add(segment(1'b0, 64, 8, 8, page - 64'd216));
    add_check();
    env.add(segment(1'b1, 64, 8, 16, page - 64'd216));
    add_check();

    // vlseg3e32 at LMUL 2: element 20 field 1
    set_config(32, 32, 1);
    env.add(segment(1'b0, 32, 3, 8, page - 64'd244));
    add_check();

    // Indexed: element 9 on the page, and element 4 field 1 of a segment
    set_config(16, 64, 1);
    index_values(values, 16, 2048, 64, 1'b1);
    values[9] = 64'h1000 + 64'h18;
    load_index(24, 64, values);
    env.add(indexed(1'b0, 1'b0, 64, 1, 8, page - 64'h1000, 24));
    add_check();
    env.add(indexed(1'b1, 1'b1, 64, 1, 8, page - 64'h1000, 24));
    add_check();
    set_config(8, 32, 0);
    index_values(values, 8, 1024, 64, 1'b1);
    values[4] = 64'h1000 - 64'd4;
    load_index(24, 16, values);
    env.add(indexed(1'b0, 1'b1, 16, 2, 8, page - 64'h1000, 24));
    add_check();
    env.add(indexed(1'b1, 1'b0, 16, 2, 8, page - 64'h1000, 24));
    add_check();
  endfunction

  task automatic test_mem_fault();
    /*verilator no_inline_task*/
    bit [63:0] page = VA_HOLE + 64'h1000;
    prologue();
    fault_map();
    map_index_pages();

    // Missing page, then access-fault page
    fault_cases(page);
    fault_cases(VA_HOLE + 64'h5000);

    // Misaligned fields: element 1 of a strided segment, field 0 of a
    // unit-stride segment, an indexed element; the masked-off elements
    // before a fault do not count
    set_config(8, 32, 0);
    env.add(strided(1'b0, 32, 2, 8, VA_DATA + 64'h100, 64'd6));
    env.add(segment(1'b1, 32, 3, 8, VA_DATA + 64'h102));
    load_index(24, 8, '{64'h0, 64'h4, 64'h9, 64'h10, 64'h0, 64'h0, 64'h0, 64'h0});
    env.add(indexed(1'b0, 1'b0, 8, 1, 8, VA_DATA + 64'h200, 24));
    set_config(8, 64, 0);
    env.add(vmv_vx(0, 64'hffff_ffff_ffff_fe1f));
    set_config(16, 32, 0);
    env.add(strided(1'b0, 32, 1, 8, page - 64'd5 * 1024, 64'd1024, 1'b0));
    env.add(strided(1'b0, 32, 2, 8, page - 64'd5 * 1024, 64'd1024, 1'b0));
    add_check();

    // The handler maps the missing page and retries from vstart
    run_program();
    env.trap_policy = TRAP_RETRY;
    env.fix_vpn.push_back(page[63:12]);
    env.fix_page.push_back('{ppn: 36'(PA_DATA[47:12] + 9), huge: 1'b0, status: TLB_OK});
    set_config(16, 16, 0);
    env.add(strided(1'b0, 16, 4, 8, page - 64'd284, 64'd40));
    env.add(unmap_item(page));
    set_config(8, 64, 0);
    env.add(segment(1'b1, 64, 8, 16, page - 64'd216));
    env.add(unmap_item(page));
    env.add(segment(1'b0, 64, 8, 16, page - 64'd216));
    env.add(unmap_item(page));
    add_check();
    finish();
  endtask

  // ------------------------------------------------------------------
  // Issue cases

  // 8-field segments resumed from a vstart inside a register, directly and
  // after a fault whose handler maps the page
  task automatic test_mem_resume();
    /*verilator no_inline_task*/
    bit [63:0] page = VA_HOLE + 64'h1000;
    bit [63:0] values[$];
    prologue();
    fault_map();
    map_index_pages();

    set_config(64, 8, 0);
    env.add(csrw(CSR_VSTART, 64'd37));
    env.add(segment(1'b0, 8, 8, 8, VA_DATA + 64'h1000));
    add_check();
    env.add(csrw(CSR_VSTART, 64'd21));
    env.add(segment(1'b0, 8, 8, 16, VA_DATA + 64'h1400, 1'b0));
    add_check();
    env.add(csrw(CSR_VSTART, 64'd45));
    env.add(segment(1'b1, 8, 8, 8, VA_DATA + 64'h5000));
    add_check();
    env.add(csrw(CSR_VSTART, 64'd30));
    env.add(strided(1'b0, 8, 8, 16, VA_DATA + 64'h2000, -64'd24));
    add_check();

    set_config(8, 64, 0);
    env.add(csrwi(CSR_VSTART, 5'd5));
    env.add(segment(1'b0, 64, 8, 8, VA_DATA + 64'h3000));
    add_check();
    set_config(16, 32, 7);
    env.add(csrwi(CSR_VSTART, 5'd3));
    env.add(segment(1'b0, 32, 8, 24, VA_DATA + 64'h3400, 1'b0));
    add_check();
    set_config(32, 16, 0);
    index_values(values, 32, 4096, 16, 1'b1);
    load_index(24, 32, values);
    env.add(csrwi(CSR_VSTART, 5'd19));
    env.add(indexed(1'b0, 1'b1, 32, 8, 8, VA_DATA + 64'h6000, 24));
    add_check();
    env.add(csrwi(CSR_VSTART, 5'd9));
    env.add(indexed(1'b1, 1'b0, 32, 8, 8, VA_DATA + 64'h9000, 24, 1'b0));
    add_check();

    // Fault at element 37 field 5, fixed and retried from vstart 37
    run_program();
    env.trap_policy = TRAP_RETRY;
    env.fix_vpn.push_back(page[63:12]);
    env.fix_page.push_back('{ppn: 36'(PA_DATA[47:12] + 9), huge: 1'b0, status: TLB_OK});
    set_config(64, 8, 0);
    env.add(segment(1'b0, 8, 8, 8, page - 64'd37 * 8 - 64'd5));
    env.add(unmap_item(page));
    env.add(segment(1'b0, 8, 8, 16, page - 64'd37 * 8 - 64'd5, 1'b0));
    env.add(unmap_item(page));
    add_check();
    finish();
  endtask

  // Fault-only-first segment loads: a fault at element 0 traps, one at
  // element 5 trims vl, whichever field faults
  task automatic test_mem_ff();
    /*verilator no_inline_task*/
    bit [63:0] page = VA_HOLE + 64'h1000;
    prologue();
    fault_map();

    set_config(16, 16, 0);
    env.add(segment(1'b0, 16, 4, 8, page - 64'd2, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();
    set_config(16, 16, 0);
    env.add(segment(1'b0, 16, 4, 8, page - 64'd40, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();
    set_config(16, 16, 0);
    env.add(segment(1'b0, 16, 4, 12, page - 64'd46, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();

    // vstart 3 faulting at element 3 trims to 3
    set_config(16, 16, 0);
    env.add(csrwi(CSR_VSTART, 5'd3));
    env.add(segment(1'b0, 16, 4, 16, page - 64'd24, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();

    // Element 5 masked off, element 6 faults
    set_config(8, 64, 0);
    env.add(vmv_vx(0, 64'hffff_ffff_ffff_ffdf));
    set_config(16, 16, 0);
    env.add(segment(1'b0, 16, 4, 8, page - 64'd40, 1'b0, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();

    // 8 fields of 64 bits: element 0 field 7 traps, element 5 field 7 trims
    set_config(8, 64, 0);
    env.add(segment(1'b0, 64, 8, 8, page - 64'd56, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    set_config(8, 64, 0);
    env.add(segment(1'b0, 64, 8, 8, page - 64'd5 * 64 - 64'd56, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();

    // Access fault page, and a misaligned element 0
    set_config(32, 8, 0);
    env.add(segment(1'b0, 8, 3, 8, VA_HOLE + 64'h3000 - 64'd7, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    set_config(32, 32, 0);
    env.add(segment(1'b0, 32, 2, 8, VA_DATA + 64'h2, 1'b1, 1'b1));
    env.add(csrr(CSR_VL));
    add_check();
    finish();
  endtask

  // Ordered indexed loads alone on the bus: no read starts before the
  // previous one has returned its data, and the reads follow element order.
  // The unordered form must keep more than one read in flight.
  task automatic check_ordered(int index_eew, int nf, int sew, int code, bit ordered);
    /*verilator no_inline_task*/
    bit [63:0] values[$];
    bit [63:0] base = VA_DATA + 64'h8000;
    int vl = vlmax(sew, code);
    int window = index_eew == 8 ? 256 : 4 * 4096;
    int step = nf * sew / 8;
    int first;
    set_config(vl, sew, code);
    index_values(values, vl, window, step < 32 ? 32 : step, 1'b0);
    load_index(24, index_eew, values);
    run_program();

    order_expect.delete();
    for (int i = 0; i < vl; i++)
      for (int f = 0; f < nf; f++)
        order_expect.push_back(env.phys(base + values[i] + 64'(f * sew / 8)));
    axi_watch_start(ordered);
    first = env.prog.size();
    env.add(indexed(1'b0, ordered, index_eew, nf, 8, base, 24));
    run_program();
    axi_watch = 1'b0;
    env.note($sformatf("%s ei%0d nf %0d: %0d reads, at most %0d in flight",
                       ordered ? "ordered" : "unordered", index_eew, nf, ar_count,
                       max_reads_open));
    if (ar_count == 0) env.fail("indexed load made no read");
    if (ordered && order_errors != 0)
      env.fail($sformatf("ordered indexed load %s: %0d reads out of order", env.prog[first].text,
                         order_errors));
    if (!ordered && max_reads_open < 2)
      env.fail($sformatf("unordered indexed load %s kept at most %0d read in flight",
                         env.prog[first].text, max_reads_open));
  endtask

  task automatic test_mem_ordered();
    /*verilator no_inline_task*/
    prologue();
    map_index_pages();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    check_ordered(64, 1, 64, 3, 1'b1);
    check_ordered(8, 1, 32, 0, 1'b1);
    check_ordered(16, 1, 16, 1, 1'b1);
    check_ordered(32, 3, 64, 1, 1'b1);
    check_ordered(64, 1, 64, 3, 1'b0);

    // Ordered stores with repeated offsets leave the highest element
    begin
      bit [63:0] values[$];
      set_config(64, 64, 3);
      index_values(values, 64, 64, 8, 1'b0);
      load_index(24, 64, values);
      env.add(indexed(1'b1, 1'b1, 64, 1, 8, VA_DATA + 64'h9000, 24));
      env.add(indexed(1'b1, 1'b1, 64, 1, 16, VA_DATA + 64'h9000, 24, 1'b0));
      env.add(indexed(1'b0, 1'b1, 64, 1, 8, VA_DATA + 64'h9000, 24));
    end
    add_check();
    finish();
  endtask

  // vl 0, and vstart at or above vl, under mask undisturbed: no trap, no
  // request, no write, vstart cleared
  task automatic quiet_case(prog_item_t item, int vstart);
    /*verilator no_inline_task*/
    int index;
    run_program();
    if (vstart != 0) env.add(csrw(CSR_VSTART, 64'(vstart)));
    index = env.prog.size() + (vstart != 0);
    watch(index);
    env.add(item);
    env.add(csrr(CSR_VSTART));
    run_program();
    if (watch_tlb_requests != 0 || watch_axi_requests != 0)
      env.fail($sformatf("%s with vl %0d and vstart %0d: %0d TLB and %0d AXI requests, expected none",
                         item.text, env.model.vl, vstart, watch_tlb_requests, watch_axi_requests));
    watch_index = -1;
  endtask

  task automatic test_mem_vl0();
    /*verilator no_inline_task*/
    bit [63:0] hole = VA_HOLE + 64'h1000 + 64'h40;
    prologue();
    fault_map();
    map_index_pages();
    set_config(8, 64, 1);
    load_index(24, 64, '{64'h0, 64'h8, 64'h10, 64'h18, 64'h20, 64'h28, 64'h30, 64'h38});
    for (int pass = 0; pass < 2; pass++) begin
      int vstart = pass == 0 ? 0 : 9;
      if (pass == 0) set_config(0, 32, 1, 1'b0, 1'b0);
      else set_config(8, 32, 1, 1'b0, 1'b0);
      quiet_case(strided(1'b0, 32, 1, 8, hole, 64'd4), vstart);
      quiet_case(strided(1'b1, 32, 1, 8, hole, -64'd4, 1'b0), vstart);
      quiet_case(indexed(1'b0, 1'b0, 64, 1, 8, hole, 24, 1'b0), vstart);
      quiet_case(indexed(1'b0, 1'b1, 64, 1, 8, hole, 24), vstart);
      quiet_case(indexed(1'b1, 1'b0, 64, 1, 8, hole, 24, 1'b0), vstart);
      quiet_case(indexed(1'b1, 1'b1, 64, 1, 8, hole, 24), vstart);
      quiet_case(segment(1'b0, 32, 4, 8, hole, 1'b0), vstart);
      quiet_case(segment(1'b1, 32, 4, 8, hole), vstart);
      quiet_case(segment(1'b0, 32, 4, 8, hole, 1'b0, 1'b1), vstart);
      quiet_case(strided(1'b0, 16, 3, 8, hole, 64'd6, 1'b0), vstart);
      quiet_case(strided(1'b1, 16, 3, 8, hole, 64'd6), vstart);
      quiet_case(indexed(1'b0, 1'b1, 64, 2, 8, hole, 24, 1'b0), vstart);
      quiet_case(indexed(1'b1, 1'b0, 64, 2, 8, hole, 24), vstart);
      env.add(csrr(CSR_VL));
      add_check();
    end
    finish();
  endtask

  // R3 and S5: a store to the bytes of an older strided or indexed load
  // whose reads wait behind a slow translation or full read ids
  task automatic test_mem_r3();
    /*verilator no_inline_task*/
    bit [63:0] values[$];
    prologue();
    map_index_pages();
    env.map(VA_ALIAS, PA_DATA + 48'(2 * 4096));
    env.mem_lat_min = 100;
    env.mem_lat_max = 200;
    for (int k = 0; k < 4; k++) begin
      bit [63:0] base = VA_DATA + 64'(k * 4 * 4096);
      env.tlb_slow_extra[base[63:12] + 2] = 60;
      set_config(16, 64, 1);
      env.add(strided(1'b0, 64, 1, 8, base, 64'd1024));
      env.add(vstore(64, 24, base + 64'h1000));
      env.add(strided(1'b0, 64, 1, 10, base + 64'h8, 64'd1024));
      env.add(strided(1'b1, 64, 1, 26, base + 64'h408, -64'd64));

      // Indexed load filling the read ids, a unit-stride load, then the store
      set_config(64, 64, 3);
      index_values(values, 64, 4096, 64, 1'b1);
      load_index(16, 64, values);
      env.add(indexed(1'b0, 1'b0, 64, 1, 8, base + 64'h2000, 16));
      env.add(vload(64, 24, base + 64'h2000));
      env.add(vstore(64, 0, base + 64'h2000));
      env.add(indexed(1'b0, 1'b1, 64, 1, 24, base + 64'h2000, 16));
      env.add(strided(1'b1, 64, 1, 8, base + 64'h2008, 64'd64));

      // Segment load against a store through the alias page
      set_config(8, 64, 0);
      env.add(segment(1'b0, 64, 4, 12, VA_DATA + 64'h2000 + 64'(k * 256)));
      env.add(strided(1'b1, 64, 2, 2, VA_ALIAS + 64'(k * 256 + 8), 64'd32));
      env.add(segment(1'b0, 64, 4, 16, VA_ALIAS + 64'(k * 256)));
      add_check();
    end
    finish();
  endtask

  // R4: the index group is rewritten right behind indexed accesses that
  // still have to move their data
  task automatic test_mem_r4();
    /*verilator no_inline_task*/
    bit [63:0] values[$];
    prologue();
    map_index_pages();
    env.mem_lat_min = 60;
    env.mem_lat_max = 200;
    set_config(32, 64, 2);
    index_values(values, 32, 8 * 4096, 8, 1'b1);
    for (int p = 0; p < 8; p++) env.tlb_slow_extra[VA_DATA[63:12] + 64'(p)] = 30;
    load_index(4, 64, values);
    env.add(indexed(1'b0, 1'b0, 64, 1, 8, VA_DATA, 4));
    env.add(op_vx("vadd", F6_VADD, 4, 4, 64'h20));
    env.add(indexed(1'b0, 1'b1, 64, 1, 12, VA_DATA, 4));
    env.add(op_vx("vadd", F6_VADD, 4, 4, 64'h40));
    env.add(indexed(1'b1, 1'b0, 64, 1, 16, VA_DATA + 64'h8000, 4));
    env.add(op_vx("vxor", F6_VXOR, 4, 4, 64'h1000));
    env.add(indexed(1'b1, 1'b1, 64, 1, 20, VA_DATA + 64'h8000, 4, 1'b0));
    env.add(op_vi("vmseq", F6_VMSEQ, 0, 8, 5'd1));
    set_config(32, 64, 1);
    env.add(indexed(1'b0, 1'b0, 64, 2, 16, VA_DATA + 64'h4000, 4));
    env.add(op_vx("vadd", F6_VADD, 4, 4, 64'h40));
    env.add(strided(1'b0, 64, 1, 20, VA_DATA + 64'h100, 64'd72, 1'b0));
    env.add(op_vi("vmsne", F6_VMSNE, 0, 4, 5'd0));
    add_check();
    finish();
  endtask

  // S4: segment loads write their field groups out of order, and
  // consumers of each field follow right behind
  task automatic test_mem_s4();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    for (int k = 0; k < 3; k++) begin
      bit [63:0] base = VA_DATA + 64'(k * 4096 + 64 * env.rng.range(0, 8));
      set_config(8, 64, 0);
      env.add(segment(1'b0, 64, 8, 8, base));
      for (int f = 7; f >= 0; f--) env.add(op_vx("vadd", F6_VADD, 16 + f, 8 + f, 64'(f)));
      env.add(vstore(64, 15, base + 64'h8000));
      set_config(32, 64, 1);
      env.add(segment(1'b0, 64, 4, 8, base + 64'h400));
      env.add(op_vv("vxor", F6_VXOR, 24, 14, 8));
      env.add(op_vv("vadd", F6_VADD, 26, 10, 12));
      env.add(strided(1'b1, 64, 2, 24, base + 64'h9000, 64'd16));
      set_config(64, 8, 0);
      env.add(strided(1'b0, 8, 8, 8, base + 64'h800, 64'd40));
      env.add(op_vv("vadd", F6_VADD, 16, 15, 9));
      env.add(vstore(8, 16, base + 64'ha000));
      add_check();
    end
    finish();
  endtask

  // ------------------------------------------------------------------
  // Random mix of every kind with faults, kills and resets

  function automatic void random_new_mem();
    /*verilator no_inline_task*/
    int     eew = EEWS[env.rng.range(0, 3)];
    int     nf = env.rng.chance(50) ? 1 : env.rng.range(2, 8);
    bit     vm = !env.rng.chance(25);
    bit     store = env.rng.chance(45);
    bit [63:0] base = hot_bases[env.rng.range(0, hot_bases.size() - 1)];
    int     kind = env.rng.range(0, 99);
    int     bytes;
    int     emul;
    int     regs;
    int     vd;

    if (kind < 45) begin
      // Strided or unit-stride segment at EEW eew
      emul = lmul_eighths(gen_lmul) * eew / gen_sew;
      regs = data_regs(emul);
      bytes = eew / 8;
      vd = regs * env.rng.range(0, nf * regs > 8 ? 31 / regs : (32 - nf * regs) / regs);
      if (!vm && vd == 0) vd = regs;
      if (env.rng.chance(5)) base += 64'(env.rng.range(1, 7));
      else base &= ~64'(bytes - 1);
      if (kind < 15 && nf > 1) begin
        env.add(segment(store, eew, nf, vd, base, vm, !store && env.rng.chance(30)));
      end else begin
        bit [63:0] stride;
        case (env.rng.range(0, 5))
          0: stride = store ? 64'(nf * bytes) : 64'd0;
          1: stride = 64'(nf * bytes * env.rng.range(1, 8));
          2: stride = -64'(nf * bytes * env.rng.range(1, 8));
          3: stride = 64'(4096 + nf * bytes);
          4: stride = 64'(bytes * env.rng.range(1, 3) + 1);
          default: stride = 64'(64 * env.rng.range(1, 16));
        endcase
        if (store && $signed(stride) > -longint'(nf * bytes) &&
            $signed(stride) < longint'(nf * bytes))
          stride = 64'(nf * bytes);
        env.add(strided(store, eew, nf, vd, base, stride, vm));
      end
    end else begin
      // Indexed at index EEW eew, data at SEW
      int  data_bytes = gen_sew / 8;
      int  index_emul = lmul_eighths(gen_lmul) * eew / gen_sew;
      int  index_regs = data_regs(index_emul);
      int  vs2 = index_regs * env.rng.range(0, 31 / index_regs);
      int  step = nf * data_bytes;
      int  window = eew == 8 ? 256 : 2 * 4096;
      int  count = vlmax(gen_sew, gen_lmul);
      bit  ordered = env.rng.chance(50);
      bit [63:0] values[$];
      regs = data_regs(lmul_eighths(gen_lmul));
      vd = regs * env.rng.range(0, nf * regs > 8 ? 31 / regs : (32 - nf * regs) / regs);
      if (!vm && vd == 0) vd = regs;
      if (count < 1) count = 1;

      // Unordered stores need distinct segments, which a small window may not hold
      if (store && !ordered && count > elem_limit(window, step)) ordered = 1'b1;
      index_values(values, count, window, step, store && !ordered);
      base &= ~64'(data_bytes - 1);
      load_index(vs2, eew, values);
      env.add(indexed(store, ordered, eew, nf, vd, base, vs2, vm));
    end
  endfunction

  task automatic random_mem_stream(int count);
    /*verilator no_inline_task*/
    make_hot_bases(1'b1);
    set_config(env.rng.range(1, 64), 64, 3);
    for (int k = 0; k < count; k++) begin
      int kind = env.rng.range(0, 99);
      if (kind < 8) random_vset();
      else if (kind < 35) env.add(random_alu());
      else if (kind < 50) env.add(random_mem());
      else if (kind < 95) random_new_mem();
      else random_csr();
    end
  endtask

  task automatic test_random_mem();
    /*verilator no_inline_task*/
    bit more;
    int count;
    if (!$value$plusargs("instructions=%d", count)) count = 400;
    prologue();
    random_map(1'b1);
    map_index_pages();
    env.irq_per_10k = 30;
    env.tlb_lat_max = 20;
    env.issue_at_release = 1'b1;

    // Memory latency and backpressure drawn per seed
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    env.ar_ready_pct = env.rng.range(30, 90);
    env.aw_ready_pct = env.rng.range(30, 90);
    env.w_ready_pct = env.rng.range(30, 90);
    env.r_gap_pct = env.rng.range(5, 40);
    env.b_gap_pct = env.rng.range(5, 40);
    env.tlb_ready_pct = env.rng.range(40, 90);
    env.resp_stall_pct = env.rng.range(10, 50);
    do begin
      random_mem_stream(count);
      repeat (2) begin
        wait_cycles(env.rng.range(2000, 8000));
        if (!env.done) pulse_reset(env.rng.range(1, 4));
      end
      another_round(more);
    end while (more);
    finish();
  endtask

  // ------------------------------------------------------------------
  // Kills, faults and resets in the middle of long accesses

  // Pages of their own for accesses that put one element on each page, at
  // offsets 0x100 to 0x2ff
  localparam bit [63:0] VA_WIDE = 64'h0000_0000_7800_0000;
  localparam bit [47:0] PA_WIDE = 48'h0000_8400_0000;
  localparam int WIDE_PAGES = 64;
  localparam bit [63:0] WIDE_STRIDE = 64'h1008;

  function automatic bit [63:0] wide_page(int page);
    /*verilator no_inline_task*/
    return VA_WIDE + 64'(page * 4096);
  endfunction

  function automatic void map_wide_pages();
    /*verilator no_inline_task*/
    for (int p = 0; p < WIDE_PAGES; p++) begin
      env.map(wide_page(p), PA_WIDE + 48'(p * 4096));
      env.fill_random(PA_WIDE + 48'(p * 4096 + 256), 512);
    end
  endfunction

  function automatic void slow_wide_page(int page, int extra);
    /*verilator no_inline_task*/
    bit [63:0] va = wide_page(page);
    env.tlb_slow_extra[va[63:12]] = extra;
  endfunction

  // Offsets from VA_WIDE onto pages first to first + count - 1 in random
  // order, element k at byte 0x100 + 8k of its page
  function automatic void page_offsets(output bit [63:0] values[$], input int first, int count);
    /*verilator no_inline_task*/
    int pages[$];
    values.delete();
    for (int p = 0; p < count; p++) pages.push_back(first + p);
    for (int p = count - 1; p > 0; p--) begin
      int other = env.rng.range(0, p);
      int page = pages[p];
      pages[p] = pages[other];
      pages[other] = page;
    end
    for (int k = 0; k < count; k++) values.push_back(64'(pages[k] * 4096 + 256 + 8 * k));
  endfunction

  // Probe of one program item: its issue, the first kill and kill done
  // after it, its first response, and the TLB answers for its pages
  int             probe_index = -1;
  bit [VPN_W-1:0] probe_vpn_first;
  bit [VPN_W-1:0] probe_vpn_last;
  longint         probe_issue_at;
  longint         probe_kill_at;
  longint         probe_done_at;
  longint         probe_resp_at;
  longint         probe_fault_at;
  int             probe_tlb_before;
  int             probe_tlb_after;
  int             probe_tlb_requests;
  int             probe_bus_requests;
  int             tlb_open;

  function automatic void probe(int index, bit [63:0] first_va, bit [63:0] last_va);
    /*verilator no_inline_task*/
    probe_index = index;
    probe_vpn_first = first_va[63:12];
    probe_vpn_last = last_va[63:12];
    probe_issue_at = -1;
    probe_kill_at = -1;
    probe_done_at = -1;
    probe_resp_at = -1;
    probe_fault_at = -1;
    probe_tlb_before = 0;
    probe_tlb_after = 0;
    probe_tlb_requests = 0;
    probe_bus_requests = 0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      tlb_open = 0;
    end else begin
      tlb_open += int'(tlb_req_valid && tlb_req_ready) - int'(tlb_rsp_valid);
      if (probe_index >= 0) begin
        if (issue_valid && issue_ready && !kill && u_core.issue_index_q == probe_index &&
            probe_issue_at < 0)
          probe_issue_at = env.cycle;
        if (probe_issue_at >= 0) begin
          bit answered;
          bit in_kill;
          answered = tlb_rsp_valid && u_tlb.answered.vpn >= probe_vpn_first &&
                     u_tlb.answered.vpn <= probe_vpn_last;
          in_kill = probe_kill_at >= 0 && probe_done_at < 0 && env.cycle > probe_kill_at;
          if (kill && probe_kill_at < 0) probe_kill_at = env.cycle;
          if (answered && probe_kill_at < 0) probe_tlb_before++;
          if (answered && in_kill) probe_tlb_after++;
          if (answered && in_kill && tlb_rsp.status != TLB_OK && probe_fault_at < 0)
            probe_fault_at = env.cycle;
          if (kill_done && probe_kill_at >= 0 && probe_done_at < 0) probe_done_at = env.cycle;
          if (resp_valid && resp_ready && u_core.inflight.size() > 0 &&
              u_core.inflight[0].index == probe_index && probe_resp_at < 0)
            probe_resp_at = env.cycle;
          if (tlb_req_valid && tlb_req_ready) probe_tlb_requests++;
          if ((ar_valid && ar_ready) || (aw_valid && aw_ready)) probe_bus_requests++;
        end
      end
    end
  end

  // One kill per run, at each delay after the issue of item. The setup
  // items go ahead of every run, because the access may overwrite them.
  // Registers and memory are compared after every kill. The sweep fails
  // when no kill lands while translations of the access are still due, or
  // with fault_expected, when no faulting translation answers after a kill.
  task automatic kill_sweep(string name, prog_item_t setup[$], prog_item_t item,
                            bit [63:0] first_va, bit [63:0] last_va, int last_delay, int step,
                            bit fault_expected);
    /*verilator no_inline_task*/
    int runs = 0;
    int in_prepass = 0;
    int committed = 0;
    int fault_after = 0;
    for (int delay = 0; delay <= last_delay; delay += step) begin
      foreach (setup[k]) env.add(setup[k]);
      run_program();
      probe(env.prog.size(), first_va, last_va);
      env.kill_after_index = env.prog.size();
      env.kill_after_delay = delay;
      env.add(item);
      run_program();
      env.kill_after_index = -1;
      runs++;
      if (probe_kill_at < 0 || probe_done_at < 0) continue;
      if (probe_tlb_before > 0 && probe_tlb_after > 0) in_prepass++;
      if (probe_resp_at >= 0 && probe_resp_at <= probe_done_at) committed++;
      if (probe_fault_at >= 0) fault_after++;
    end
    probe_index = -1;
    env.note($sformatf("%s: %0d kills, %0d inside the pre-pass, %0d after a move (no flush), %0d before a faulting translation",
                       name, runs, in_prepass, committed, fault_after));
    if (in_prepass == 0)
      env.fail($sformatf("%s: no kill landed while translations of the access were due", name));
    if (fault_expected && fault_after == 0)
      env.fail($sformatf("%s: no faulting translation answered between a kill and kill done",
                         name));
  endtask

  // S2 and R6 with strides and indices: a kill during the long pre-pass of
  // accesses over 16 pages each, some slow to translate
  task automatic test_mem_kill();
    /*verilator no_inline_task*/
    bit [63:0]  values[$];
    prog_item_t setup[$];
    prologue();
    map_index_pages();
    map_wide_pages();
    env.check_after_kill = 1'b1;
    env.mem_lat_min = 20;
    env.mem_lat_max = 60;
    env.tlb_lat_max = 4;
    for (int p = 3; p < WIDE_PAGES; p += 4) slow_wide_page(p, 20);
    set_config(16, 64, 2);
    run_program();

    kill_sweep("vlse64", setup, strided(1'b0, 64, 1, 16, wide_page(0) + 64'h100, WIDE_STRIDE),
               wide_page(0), wide_page(15), 132, 12, 1'b0);

    // Destination on its own index group, as in R6
    page_offsets(values, 16, 16);
    setup.push_back(index_load(8, 64, values));
    kill_sweep("vluxei64 v8 indexed by v8", setup, indexed(1'b0, 1'b0, 64, 1, 8, VA_WIDE, 8),
               wide_page(16), wide_page(31), 132, 12, 1'b0);

    setup.delete();
    kill_sweep("vsse32 with a negative stride", setup,
               strided(1'b1, 32, 1, 20, wide_page(47) + 64'h200, -(WIDE_STRIDE - 64'd4)),
               wide_page(32), wide_page(47), 132, 12, 1'b0);

    page_offsets(values, 48, 16);
    setup.push_back(index_load(28, 64, values));
    kill_sweep("vsuxei64", setup, indexed(1'b1, 1'b0, 64, 1, 24, VA_WIDE, 28), wide_page(48),
               wide_page(63), 132, 12, 1'b0);

    setup.delete();
    kill_sweep("vlsseg2e32", setup,
               strided(1'b0, 32, 2, 4, wide_page(0) + 64'h140, WIDE_STRIDE), wide_page(0),
               wide_page(15), 132, 12, 1'b0);
    env.check_after_kill = 1'b0;
    finish();
  endtask

  // S2: the element 12 page of each access is missing and slow to
  // translate, so the pre-pass finds the fault after many of the kills.
  // A moved access answers with its trap before kill done, a flushed one
  // is issued again and traps then.
  task automatic test_mem_kill_fault();
    /*verilator no_inline_task*/
    bit [63:0]  values[$];
    prog_item_t setup[$];
    prologue();
    map_index_pages();
    map_wide_pages();
    env.check_after_kill = 1'b1;
    env.mem_lat_min = 20;
    env.mem_lat_max = 60;
    env.tlb_lat_max = 4;
    for (int p = 1; p < WIDE_PAGES; p += 4) slow_wide_page(p, 15);
    for (int page = 12; page < WIDE_PAGES; page += 16) begin
      env.unmap(wide_page(page));
      slow_wide_page(page, 40);
    end
    set_config(16, 64, 2);
    run_program();

    kill_sweep("vlse64 faulting at element 12", setup,
               strided(1'b0, 64, 1, 16, wide_page(0) + 64'h100, WIDE_STRIDE), wide_page(0),
               wide_page(15), 180, 12, 1'b1);

    page_offsets(values, 16, 16);
    setup.push_back(index_load(24, 64, values));
    kill_sweep("vluxei64 with one element on a missing page", setup,
               indexed(1'b0, 1'b0, 64, 1, 8, VA_WIDE, 24), wide_page(16), wide_page(31), 180, 12,
               1'b1);

    setup.delete();
    kill_sweep("vsse64 faulting at element 12", setup,
               strided(1'b1, 64, 1, 20, wide_page(32) + 64'h100, WIDE_STRIDE), wide_page(32),
               wide_page(47), 180, 12, 1'b1);

    kill_sweep("vlsseg2e32 faulting at element 12 field 0", setup,
               strided(1'b0, 32, 2, 4, wide_page(0) + 64'h140, WIDE_STRIDE), wide_page(0),
               wide_page(15), 180, 12, 1'b1);
    env.check_after_kill = 1'b0;
    finish();
  endtask

  // Forward progress under interrupt kills. An ordered indexed load of 512
  // elements reads one element per round trip, about 100,000 cycles on a
  // 200-cycle memory, while the core kills for an interrupt every 333 cycles
  // or so. The load must commit at its first read and respond, and a kill
  // after that waits for its pre-pass, which is what kill_i to kill_done_o
  // measures here.
  bit     progress_watch = 1'b0;
  longint progress_kill_at;
  longint progress_longest;
  int     progress_kills;

  always @(negedge clk) begin
    if (progress_watch && rst_n) begin
      if (kill && progress_kill_at < 0) progress_kill_at = env.cycle;
      if (kill_done && progress_kill_at >= 0) begin
        if (env.cycle - progress_kill_at > progress_longest)
          progress_longest = env.cycle - progress_kill_at;
        progress_kill_at = -1;
        progress_kills++;
      end
    end
  end

  task automatic test_mem_irq_progress();
    /*verilator no_inline_task*/
    bit [63:0] values[$];
    bit [63:0] base = VA_DATA + 64'h8000;
    int        vl = vlmax(8, 3);
    prologue();
    map_index_pages();
    env.mem_lat_min = 200;
    env.mem_lat_max = 200;
    set_config(vl, 8, 3);
    index_values(values, vl, 256, 1, 1'b0);
    load_index(16, 8, values);
    run_program();

    progress_kill_at = -1;
    progress_longest = 0;
    progress_kills = 0;
    progress_watch = 1'b1;
    env.irq_per_10k = 30;
    env.add(indexed(1'b0, 1'b1, 8, 1, 8, base, 16));
    run_program();
    env.irq_per_10k = 0;
    progress_watch = 1'b0;
    env.note($sformatf("vloxei8.v of %0d elements: %0d kills, longest kill_i to kill_done_o %0d cycles",
                       vl, progress_kills, progress_longest));
    if (progress_kills == 0) env.fail("no interrupt kill landed during the ordered load");
    add_check();
    finish();
  endtask

  // Reset at a handshake seen at the ports after the issue of the probed
  // item: its count-th TLB request or its count-th AXI read or write
  // address. The reset falls 3 time units after that clock edge, so the
  // request it follows is still open. The state of the bus and the TLB is
  // kept for the tally.
  typedef enum int {
    AT_TLB,
    AT_BUS
  } reset_port_e;

  typedef struct {
    reset_port_e port;
    int          count;
  } reset_point_t;

  bit reset_armed;
  bit reset_fired;
  bit reset_in_access;
  int reset_tlb_open;
  int reset_bus_open;

  function automatic bit reset_due(reset_point_t point);
    /*verilator no_inline_task*/
    if (probe_issue_at < 0) return 1'b0;
    if (point.port == AT_TLB) return probe_tlb_requests >= point.count;
    return probe_bus_requests >= point.count;
  endfunction

  task automatic reset_at(reset_point_t point);
    /*verilator no_inline_task*/
    reset_fired = 1'b0;
    while (reset_armed && !reset_due(point)) @(posedge clk);
    if (!reset_armed) return;
    reset_fired = 1'b1;
    reset_in_access = probe_resp_at < 0;
    reset_tlb_open = tlb_open;
    reset_bus_open = reads_open + writes_open;
    pulse_reset(env.rng.range(1, 4));
  endtask

  // The access runs once with a reset at each point, then again from its
  // setup, and registers and memory are compared. A point the access never
  // reaches leaves its run without a reset. The sweep fails unless some
  // reset lands while translations are outstanding and some while bus
  // transactions are.
  task automatic reset_sweep(string name, prog_item_t setup[$], prog_item_t item,
                             reset_point_t points[$]);
    /*verilator no_inline_task*/
    int fired = 0;
    int in_prepass = 0;
    int on_bus = 0;
    foreach (points[p]) begin
      foreach (setup[k]) env.add(setup[k]);
      run_program();
      probe(env.prog.size(), '0, '0);
      env.add(item);
      foreach (setup[k]) env.add(setup[k]);
      env.add(item);
      add_check();
      reset_armed = 1'b1;
      fork
        reset_at(points[p]);
      join_none
      run_program();
      reset_armed = 1'b0;
      wait fork;
      if (!env.done) run_program();
      if (reset_fired) fired++;
      if (reset_fired && reset_in_access) begin
        if (reset_tlb_open > 0) in_prepass++;
        if (reset_bus_open > 0) on_bus++;
      end
    end
    probe_index = -1;
    env.note($sformatf("%s: %0d resets in %0d runs, %0d with translations and %0d with bus transactions open",
                       name, fired, points.size(), in_prepass, on_bus));
    if (in_prepass == 0)
      env.fail($sformatf("%s: no reset landed while translations were outstanding", name));
    if (on_bus == 0)
      env.fail($sformatf("%s: no reset landed while bus transactions were outstanding", name));
  endtask

  task automatic test_mem_reset();
    /*verilator no_inline_task*/
    bit [63:0]  values[$];
    prog_item_t setup[$];
    reset_point_t points[$] = '{'{AT_TLB, 1}, '{AT_TLB, 2}, '{AT_TLB, 5}, '{AT_BUS, 1},
                                '{AT_BUS, 3}, '{AT_BUS, 8}};
    prologue();
    map_index_pages();
    map_wide_pages();
    env.issue_at_release = 1'b1;
    env.mem_lat_min = 40;
    env.mem_lat_max = 120;
    for (int p = 2; p < WIDE_PAGES; p += 5) slow_wide_page(p, 20);
    run_program();

    page_offsets(values, 0, 16);
    setup.push_back(vset(16, 64, 2));
    setup.push_back(index_load(24, 64, values));
    reset_sweep("vluxei64", setup, indexed(1'b0, 1'b0, 64, 1, 8, VA_WIDE, 24), points);

    page_offsets(values, 32, 16);
    setup.delete();
    setup.push_back(vset(16, 64, 2));
    setup.push_back(index_load(28, 32, values));
    reset_sweep("vsoxei32", setup, indexed(1'b1, 1'b1, 32, 1, 16, VA_WIDE, 28), points);

    page_offsets(values, 16, 16);
    setup.delete();
    setup.push_back(vset(16, 64, 2));
    setup.push_back(index_load(24, 64, values));
    reset_sweep("vluxseg2ei64", setup, indexed(1'b0, 1'b0, 64, 2, 8, VA_WIDE, 24), points);

    // The segment load crosses onto a page that is slow to translate
    setup.delete();
    setup.push_back(vset(16, 64, 2));
    env.tlb_slow_extra[VA_DATA[63:12] + 3] = 30;
    reset_sweep("vlseg4e32", setup, segment(1'b0, 32, 4, 8, VA_DATA + 64'h3000 - 64'h80), points);
    reset_sweep("vssseg3e16", setup,
                strided(1'b1, 16, 3, 16, wide_page(48) + 64'h100, WIDE_STRIDE), points);
    finish();
  endtask

  // S5 under strided, segment and indexed accesses: stores and loads of the
  // same bytes through two virtual pages of one physical page, a strided
  // load that crosses onto the aliased page, and an ordered indexed store
  // that alternates between the two names
  task automatic test_mem_alias();
    /*verilator no_inline_task*/
    prologue();
    map_index_pages();
    env.map(VA_ALIAS, PA_DATA + 48'(2 * 4096));
    env.map(VA_ALIAS + 64'h1000, PA_DATA + 48'(3 * 4096));
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    for (int k = 0; k < 4; k++) begin
      int        offset = 8 * env.rng.range(0, 480);
      bit [63:0] data_va = VA_DATA + 64'h2000 + 64'(offset);
      bit [63:0] alias_va = VA_ALIAS + 64'(offset);
      bit [63:0] values[$];
      set_config(16, 64, 2);

      // Store, then load through the other name
      env.add(strided(1'b1, 64, 1, 8, data_va, 64'd24));
      env.add(strided(1'b0, 64, 1, 16, alias_va, 64'd16));
      env.add(segment(1'b1, 32, 4, 8, alias_va + 64'h40));
      env.add(segment(1'b0, 32, 4, 16, data_va + 64'h40));

      // Load, then a store over its bytes through the other name
      env.add(strided(1'b0, 64, 2, 24, alias_va, 64'd48));
      env.add(strided(1'b1, 64, 2, 8, data_va, 64'd48));

      // Strided load over pages 1 to 3, whose page 2 a store wrote as the alias
      env.add(strided(1'b1, 64, 1, 24, VA_ALIAS + 64'(offset % 512), 64'd512));
      env.add(strided(1'b0, 64, 1, 16, VA_DATA + 64'h1000 + 64'(offset % 512), 64'd512));

      // Elements 2j and 2j + 1 name one location, and the ordered store
      // leaves element 2j + 1
      values.delete();
      for (int j = 0; j < 8; j++) begin
        values.push_back(data_va + 64'(8 * j));
        values.push_back(alias_va + 64'(8 * j));
      end
      load_index(28, 64, values);
      env.add(indexed(1'b1, 1'b1, 64, 1, 8, 64'd0, 28));
      env.add(indexed(1'b0, 1'b0, 64, 1, 16, 64'd0, 28));
      env.add(strided(1'b0, 64, 1, 20, data_va, 64'd8));
      add_check();
    end
    finish();
  endtask

  // ------------------------------------------------------------------
  // Request rate: one element request per cycle while the bus accepts
  // them and ids are free, measured from the first to the last request

  task automatic rate_case(prog_item_t item, bit store, string name, inout bit missed);
    /*verilator no_inline_task*/
    real rate;
    run_program();
    axi_watch_start(1'b0);
    env.add(item);
    run_program();
    axi_watch = 1'b0;
    if (store) rate = aw_open_at_last > 0 ? real'(aw_count) / real'(aw_open_at_last) : 0.0;
    else rate = ar_open_at_last > 0 ? real'(ar_count) / real'(ar_open_at_last) : 0.0;
    $display("METRIC mem_rate_%s %0.2f target 1.00 (%0d requests in %0d open cycles)", name,
             rate, store ? aw_count : ar_count, store ? aw_open_at_last : ar_open_at_last);
    if (rate < 1.0) begin
      env.note($sformatf("%s: %0.2f element requests per open cycle, target 1", item.text,
                         rate));
      missed = 1'b1;
    end
  endtask

  task automatic test_mem_rate();
    /*verilator no_inline_task*/
    bit [63:0] values[$];
    bit        missed = 1'b0;
    prologue();
    map_index_pages();
    quiet_world();
    env.mem_lat_min = 20;
    env.mem_lat_max = 20;
    set_config(64, 64, 3);
    index_values(values, 64, 8 * 4096, 64, 1'b1);
    load_index(16, 64, values);
    rate_case(strided(1'b0, 64, 1, 8, VA_DATA, 64'd64), 1'b0, "vlse64", missed);
    rate_case(indexed(1'b0, 1'b0, 64, 1, 8, VA_DATA, 16), 1'b0, "vluxei64", missed);
    rate_case(strided(1'b1, 64, 1, 8, VA_DATA + 64'h8000, 64'd64), 1'b1, "vsse64", missed);
    rate_case(indexed(1'b1, 1'b0, 64, 1, 8, VA_DATA, 16), 1'b1, "vsuxei64", missed);
    set_config(256, 16, 2);
    rate_case(strided(1'b0, 16, 1, 8, VA_DATA + 64'h10000, -64'd34), 1'b0, "vlse16", missed);
    finish();
    if (missed) env.fail("strided or indexed requests below one per cycle while the bus accepts them");
  endtask

  // ------------------------------------------------------------------
  // Unit-stride segment beats: a segment access moves whole 32-byte beats,
  // so it reads or writes each line of its bytes exactly once, as a
  // unit-stride access of the same bytes does

  bit     beat_watch;
  longint beat_ar;
  longint beat_aw;
  longint beat_w;
  longint beat_strobes;
  int     beat_ar_bursts;
  int     beat_aw_bursts;

  always @(negedge clk) begin
    if (beat_watch && rst_n) begin
      if (ar_valid && ar_ready) begin
        beat_ar += longint'(ar.len) + 1;
        beat_ar_bursts++;
      end
      if (aw_valid && aw_ready) begin
        beat_aw += longint'(aw.len) + 1;
        beat_aw_bursts++;
      end
      if (w_valid && w_ready) begin
        beat_w++;
        beat_strobes += $countones(w.strb);
      end
    end
  end

  // One access alone on the bus, counted from its issue to the end of its
  // last write response
  task automatic segment_beats_case(bit store, int eew, int code, int nf, int vl,
                                    bit [63:0] base, inout int failures);
    /*verilator no_inline_task*/
    int     bytes = vl * nf * eew / 8;
    longint lines = longint'((base + 64'(bytes - 1)) >> 5) - longint'(base >> 5) + 1;
    string  text;
    string  seen;
    bit     bad;
    set_config(vl, eew, code);
    run_program();
    beat_ar = 0;
    beat_aw = 0;
    beat_w = 0;
    beat_strobes = 0;
    beat_ar_bursts = 0;
    beat_aw_bursts = 0;
    beat_watch = 1'b1;
    env.add(segment(store, eew, nf, 8, base));
    text = env.prog[env.prog.size() - 1].text;
    run_program();
    beat_watch = 1'b0;
    seen = $sformatf("%s at vl %0d: %0d bytes on %0d lines, %0d read beats in %0d bursts, %0d write beats in %0d bursts, %0d W beats with %0d strobes",
                     text, vl, bytes, lines, beat_ar, beat_ar_bursts, beat_aw, beat_aw_bursts,
                     beat_w, beat_strobes);
    if (store) bad = beat_ar != 0 || beat_aw != lines || beat_w != lines ||
                     beat_strobes != longint'(bytes);
    else bad = beat_ar != lines || beat_aw != 0 || beat_w != 0;
    env.note(seen);
    if (bad) begin
      failures++;
      env.note($sformatf("beat count off: %0d %s beats expected", lines, store ? "write" : "read"));
    end
    add_check();
  endtask

  task automatic test_mem_segment_beats();
    /*verilator no_inline_task*/
    // eew, LMUL code, nf, vl
    int cases[12][4] = '{'{8, 0, 2, 64}, '{16, 0, 3, 32}, '{32, 1, 4, 32}, '{32, 0, 4, 16},
                        '{64, 0, 5, 8}, '{8, 7, 6, 32}, '{16, 0, 7, 19}, '{64, 0, 8, 8},
                        '{8, 0, 8, 64}, '{64, 2, 2, 29}, '{32, 1, 3, 5}, '{16, 6, 8, 4}};
    int failures = 0;
    int count = 0;
    prologue();
    env.mem_lat_min = 20;
    env.mem_lat_max = 200;
    foreach (cases[k]) begin
      int eew = cases[k][0];
      int bytes = eew / 8;
      for (int variant = 0; variant < 4; variant++) begin
        bit        store = variant[0];
        bit [63:0] offset = variant[1] ? 64'(bytes * env.rng.range(1, 32 / bytes - 1)) : 64'd0;
        bit [63:0] page = VA_DATA + 64'((store ? 16 : 2) + (k % 8)) * 64'h1000;
        segment_beats_case(store, eew, cases[k][1], cases[k][2], cases[k][3],
                           page + 64'(64 * env.rng.range(0, 40)) + offset, failures);
        count++;
      end
    end

    // Across a 4 KiB boundary, where the bursts split
    segment_beats_case(1'b0, 16, 0, 4, 32, VA_DATA + 64'h6000 - 64'h86, failures);
    segment_beats_case(1'b1, 16, 0, 4, 32, VA_DATA + 64'h13000 - 64'h86, failures);
    segment_beats_case(1'b0, 64, 1, 3, 16, VA_DATA + 64'h7000 - 64'h98, failures);
    segment_beats_case(1'b1, 64, 1, 3, 16, VA_DATA + 64'h14000 - 64'h98, failures);
    count += 4;
    finish();
    if (failures != 0)
      env.fail($sformatf("%0d of %0d segment accesses moved more or fewer beats than the lines they cover",
                         failures, count));
  endtask

  // ------------------------------------------------------------------

  task automatic run_mem_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "mem_strided": test_mem_strided();
      "mem_indexed": test_mem_indexed();
      "mem_segment": test_mem_segment();
      "mem_fault": test_mem_fault();
      "mem_resume": test_mem_resume();
      "mem_ff": test_mem_ff();
      "mem_ordered": test_mem_ordered();
      "mem_vl0": test_mem_vl0();
      "mem_r3": test_mem_r3();
      "mem_r4": test_mem_r4();
      "mem_s4": test_mem_s4();
      "random_mem": test_random_mem();
      "mem_rate": test_mem_rate();
      "mem_kill": test_mem_kill();
      "mem_kill_fault": test_mem_kill_fault();
      "mem_irq_progress": test_mem_irq_progress();
      "mem_reset": test_mem_reset();
      "mem_alias": test_mem_alias();
      "mem_segment_beats": test_mem_segment_beats();
      "mem_kill_progress": test_mem_kill_progress();
      "reset_response": test_reset_response();
      default: found = 1'b0;
    endcase
  endtask
