// Unit testbench of mvu_fma, standing in for the sequencer and register file

module tb_fma;
  import mvu_pkg::*;

  localparam int CycleLimit = 20_000_000;
  localparam int StallLimit = 5000;
  localparam int ImageBytes = NUM_VREGS * VLENB;
  localparam int MaxElems = 256;
  localparam int SpecialMinPct = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic    disp_valid;
  logic    disp_ready;
  disp_t   disp;
  logic    rq_valid;
  logic    rq_ready;
  op_req_t rq;
  logic    opnd_valid;
  logic    opnd_ready;
  opnd_t   opnd;
  logic    wr_valid;
  logic    wr_ready;
  wr_req_t wr;
  logic    cpl_valid;
  cpl_t    cpl;

  mvu_fma dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_ready_o(disp_ready),
      .disp_i      (disp),
      .rq_valid_o  (rq_valid),
      .rq_ready_i  (rq_ready),
      .rq_o        (rq),
      .opnd_valid_i(opnd_valid),
      .opnd_ready_o(opnd_ready),
      .opnd_i      (opnd),
      .wr_valid_o  (wr_valid),
      .wr_ready_i  (wr_ready),
      .wr_o        (wr),
      .cpl_valid_o (cpl_valid),
      .cpl_o       (cpl)
  );

  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // One reference vector
  typedef struct {
    string  op;
    int     src_w;
    int     dst_w;
    int     rm;
    longint a;
    longint b;
    longint c;
    longint result;
    int     flags;
  } vec_t;

  // One instruction as the sequencer holds it
  typedef struct {
    bit     valid;
    string  op;
    int     src_w;
    int     dst_w;
    int     rm;
    bit     scalar;
    int     vl;
    bit     masked;
    int     vd;
    int     vs1;
    int     vs2;
    longint scalar_value;
    int     active_count;
    bit     active[MaxElems];
    bit     written[MaxElems];
    bit     group_last[NUM_GROUPS];
    longint expected[MaxElems];
    int     exp_flags[MaxElems];
    int     vec_index[MaxElems];
    int     flags_or;
    int     first_vec;
    int     num_vecs;
  } insn_t;

  // Test knobs
  string test_name;
  int seed;
  string vec_path;
  int vec_file;
  bit vec_done;
  int disp_pct;
  int rq_pct;
  int opnd_gap_pct;
  int opnd_delay_max;
  int wr_pct;
  int vl0_pct;
  int vf_pct;
  int insn_limit;
  bit filter_widen_subnormal;
  bit filter_macc;
  bit rate_test;
  bit empty_pattern;
  int empty_run;
  int empty_behind;

  // A test may take one part of the file, in blocks of PartLines lines
  localparam int PartLines = 1000;
  int part;
  int parts;
  int line_count;

  // Vectors waiting to be used, and every vector assigned to an instruction
  vec_t pending[$];
  vec_t used[$];
  int used_special[$];

  // Sequencer and register file state. Each slot reads its own register
  // image, filled at dispatch, so that instructions in flight need no
  // register allocation.
  insn_t slots[NUM_SLOTS];
  longint slot_age[NUM_SLOTS];
  longint insn_age;
  byte unsigned image[NUM_SLOTS][ImageBytes];
  int free_slots[$];
  int insns_made;
  int insns_done;
  int errors;
  int checked_sets;
  int special_sets;
  longint cycle;
  longint last_progress;

  // Coverage of the directed widening case, per rounding mode
  int subnormal_in[5];
  int subnormal_out[5];

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  // Vector file

  function automatic bit widening(input string op);
    return op.substr(0, 1) == "fw";
  endfunction

  function automatic bit uses_c(input string op);
    return op inside {"fmacc", "fnmacc", "fmsac", "fnmsac", "fmadd", "fnmadd", "fmsub", "fnmsub",
                      "fwmacc", "fwnmacc", "fwmsac", "fwnmsac"};
  endfunction

  function automatic bit uses_a_vector(input string op);
    return op != "frsub";
  endfunction

  function automatic int width_a(input vec_t v);
    return v.src_w;
  endfunction

  function automatic int width_b(input vec_t v);
    return (v.op inside {"fwaddw", "fwsubw"}) ? v.dst_w : v.src_w;
  endfunction

  function automatic int exp_bits(input int width);
    return (width == 16) ? 5 : (width == 32) ? 8 : 11;
  endfunction

  function automatic bit is_special(input longint bits, input int width);
    int e;
    longint biased;
    e = exp_bits(width);
    biased = (bits >> (width - 1 - e)) & ((64'd1 << e) - 1);
    return biased == 0 || biased >= (64'd1 << e) - 4;
  endfunction

  function automatic bit is_subnormal(input longint bits, input int width);
    int e;
    longint biased, fraction;
    e = exp_bits(width);
    biased = (bits >> (width - 1 - e)) & ((64'd1 << e) - 1);
    fraction = bits & ((64'd1 << (width - 1 - e)) - 1);
    return biased == 0 && fraction != 0;
  endfunction

  function automatic bit special_set(input vec_t v);
    bit s;
    s = is_special(v.a, width_a(v)) || is_special(v.b, width_b(v));
    if (uses_c(v.op)) s |= is_special(v.c, v.dst_w);
    return s;
  endfunction

  function automatic bit keep(input vec_t v);
    if (filter_macc) return v.op == "fmacc";
    if (filter_widen_subnormal) begin
      return widening(v.op) && v.src_w == 16 &&
          (is_subnormal(v.a, 16) || is_subnormal(v.b, width_b(v)) || is_subnormal(v.result, 32) ||
           (uses_c(v.op) && is_subnormal(v.c, 32)));
    end
    return 1'b1;
  endfunction

  // Reads until one kept vector is pending, and returns 0 at the end of the file
  function automatic bit read_vector();
    string line;
    vec_t v;
    int n;
    while (!vec_done) begin
      if ($fgets(line, vec_file) == 0) begin
        vec_done = 1'b1;
        break;
      end
      if (line.len() < 2) continue;
      line_count++;
      if (((line_count - 1) / PartLines) % parts != part) continue;
      n = $sscanf(
          line,
          "%s %d %d %d %h %h %h %h %h",
          v.op,
          v.src_w,
          v.dst_w,
          v.rm,
          v.a,
          v.b,
          v.c,
          v.result,
          v.flags
      );
      if (n != 9) begin
        fail($sformatf("unparsed vector line: %s", line));
        continue;
      end
      if (keep(v)) begin
        pending.push_back(v);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit same_key(input vec_t x, input vec_t y);
    return x.op == y.op && x.src_w == y.src_w && x.rm == y.rm;
  endfunction

  // Fills pending with up to limit vectors of the key of its first entry
  function automatic int run_length(input int limit);
    int n;
    if (pending.size() == 0) void'(read_vector());
    if (pending.size() == 0) return 0;
    n = 1;
    while (n < limit) begin
      if (n >= pending.size() && !read_vector()) break;
      if (!same_key(pending[n], pending[0])) break;
      n++;
    end
    return n;
  endfunction

  // Register image helpers

  function automatic int ew_bytes(input int width);
    return width / 8;
  endfunction

  function automatic void put_elem(input int slot, input int vreg, input int index, input int width,
                                   input longint value);
    int base;
    base = vreg * VLENB + index * ew_bytes(width);
    for (int i = 0; i < ew_bytes(width); i++) begin
      image[slot][base+i] = value[8*i+:8];
    end
  endfunction

  function automatic int fma_op(input string op);
    case (op)
      "fadd": return FMA_ADD;
      "fsub": return FMA_SUB;
      "frsub": return FMA_RSUB;
      "fmul": return FMA_MUL;
      "fmacc": return FMA_MACC;
      "fnmacc": return FMA_NMACC;
      "fmsac": return FMA_MSAC;
      "fnmsac": return FMA_NMSAC;
      "fmadd": return FMA_MADD;
      "fnmadd": return FMA_NMADD;
      "fmsub": return FMA_MSUB;
      "fnmsub": return FMA_NMSUB;
      "fwadd": return FMA_WADD;
      "fwsub": return FMA_WSUB;
      "fwaddw": return FMA_WADDW;
      "fwsubw": return FMA_WSUBW;
      "fwmul": return FMA_WMUL;
      "fwmacc": return FMA_WMACC;
      "fwnmacc": return FMA_WNMACC;
      "fwmsac": return FMA_WMSAC;
      "fwnmsac": return FMA_WNMSAC;
      default: return -1;
    endcase
  endfunction

  function automatic vsew_e sew_of(input int width);
    return (width == 16) ? SEW_16 : (width == 32) ? SEW_32 : SEW_64;
  endfunction

  // Builds the next instruction into a slot and returns its uop, or 0 when
  // the vectors are used up
  function automatic bit make_insn(input int slot, output uop_t uop);
    insn_t insn;
    int emul, vlmax, per_reg, avail, vl, next_vec, regs[$], pick, base;
    bit mask_bits[MaxElems];
    bit zero_vl, all_off, long_insn, empty_insn;
    vec_t   v;
    longint junk;

    // The vl 0 pattern puts one to three empty instructions behind each
    // LMUL 8 one
    empty_insn = empty_pattern && empty_run > 0;
    long_insn = empty_pattern && empty_run == 0;

    avail = run_length(rate_test ? 1 : (long_insn ? MaxElems : 64));
    if (avail == 0) return 1'b0;
    v = pending[0];

    insn = '{default: 0};
    insn.valid = 1'b1;
    insn.op = v.op;
    insn.src_w = v.src_w;
    insn.dst_w = v.dst_w;
    insn.rm = v.rm;
    insn.scalar = !uses_a_vector(v.op) || ($urandom_range(99) < vf_pct);

    // Shape: destination EMUL, vl and mask
    emul = (rate_test || long_insn) ? 8 : (1 << $urandom_range(3));
    per_reg = VLEN / v.dst_w;
    vlmax = emul * per_reg;

    // A scalar form uses one vector for all its elements, so keep it short
    if (insn.scalar && !rate_test && !long_insn) vlmax = per_reg;
    zero_vl = empty_insn || (!rate_test && !long_insn && $urandom_range(99) < vl0_pct);
    vl = zero_vl ? 0 : ((rate_test || long_insn) ? vlmax : $urandom_range(vlmax, 1));
    insn.masked = !rate_test && $urandom_range(1);
    all_off = insn.masked && ($urandom_range(99) < vl0_pct);
    for (int i = 0; i < MaxElems; i++) begin
      mask_bits[i] = !insn.masked || (!all_off && $urandom_range(3) != 0);
    end

    // Registers: v0 holds the mask, the rest are drawn from v8 up
    regs = {};
    for (int r = 8; r < NUM_VREGS; r += emul) regs.push_back(r);
    regs.shuffle();
    insn.vd  = regs[0];
    insn.vs2 = regs[1];
    insn.vs1 = regs[2];

    // Image: random background, then the mask and the vectors
    for (int i = 0; i < ImageBytes; i++) image[slot][i] = 8'($urandom);
    for (int i = 0; i < VLEN; i++) begin
      image[slot][i/8][i%8] = (i < MaxElems) ? mask_bits[i] : 1'b0;
    end

    next_vec = 0;
    insn.first_vec = used.size();
    for (int i = 0; i < vl; i++) begin
      if (!mask_bits[i]) continue;
      if (insn.scalar) begin
        if (next_vec == 0) begin
          next_vec = 1;
          used.push_back(v);
          used_special.push_back(special_set(v));
        end
      end else begin
        if (next_vec >= avail) begin
          vl = i;
          break;
        end
        v = pending[next_vec];
        next_vec++;
        used.push_back(v);
        used_special.push_back(special_set(v));
      end
      insn.active[i] = 1'b1;
      insn.active_count++;
      insn.expected[i]  = v.result;
      insn.exp_flags[i] = v.flags;
      insn.vec_index[i] = used.size() - 1;
      insn.flags_or |= v.flags;
      if (!insn.scalar) put_elem(slot, insn.vs1, i, width_a(v), v.a);
      put_elem(slot, insn.vs2, i, width_b(v), v.b);
      put_elem(slot, insn.vd, i, v.dst_w, v.c);
    end
    for (int i = 0; i < next_vec; i++) void'(pending.pop_front());
    insn.num_vecs = used.size() - insn.first_vec;
    insn.vl = vl;
    insn.scalar_value = insn.scalar ? v.a : 0;

    uop = '0;
    uop.unit = UNIT_FMA;
    uop.op = OP_W'(fma_op(v.op));
    uop.sew = sew_of(v.src_w);
    uop.eew_d = sew_of(v.dst_w);
    uop.eew_a = sew_of(v.src_w);
    uop.eew_b = sew_of(width_b(v));
    uop.vl = VL_W'(vl);
    uop.vm = !insn.masked;
    uop.src_a = insn.scalar ? SRC_SCALAR : SRC_VEC;
    uop.vd = VREG_W'(insn.vd);
    uop.vs1 = VREG_W'(insn.vs1);
    uop.vs2 = VREG_W'(insn.vs2);
    uop.scalar = insn.scalar ? insn.scalar_value : 0;
    uop.frm = frm_e'(v.rm);
    uop.lmul = vlmul_e'($clog2(emul));

    if (vl == 0) begin
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (slots[other].valid) begin
          empty_behind++;
          break;
        end
      end
    end
    if (empty_pattern) empty_run = empty_insn ? empty_run - 1 : $urandom_range(3, 1);

    slots[slot] = insn;
    slot_age[slot] = insn_age++;
    insns_made++;
    return 1'b1;
  endfunction

  // Operand delivery: each selector reads a group of its slot's image, or
  // reuses the last group it read, and spreads a narrow source
  typedef struct {
    op_req_t req;
    longint  due;
  } pending_rq_t;

  pending_rq_t rq_queue[$];
  logic [GROUP_W-1:0] held[3];

  function automatic logic [GROUP_W-1:0] group_bits(input int slot, input int group);
    logic [GROUP_W-1:0] bits;
    for (int i = 0; i < GROUP_BYTES; i++) bits[8*i+:8] = image[slot][group*GROUP_BYTES+i];
    return bits;
  endfunction

  function automatic logic [GROUP_W-1:0] select_operand(input int slot, input opnd_sel_t sel,
                                                        input int which);
    logic [GROUP_W-1:0] out;
    int eew, wide, m;
    if (!sel.valid) return '0;
    if (sel.read) held[which] = group_bits(slot, int'(sel.group));
    if (sel.ratio == 0) return held[which];
    eew = 8 << sel.eew;
    wide = eew << sel.ratio;
    m = (GROUP_W / eew) >> sel.ratio;
    out = '0;
    for (int k = 0; k < m; k++) begin
      for (int bit_index = 0; bit_index < eew; bit_index++) begin
        out[k*wide+bit_index] = held[which][(int'(sel.part)*m+k)*eew+bit_index];
      end
    end
    return out;
  endfunction

  function automatic logic [MASK_STEP_W-1:0] mask_bits_of(input int slot, input int base);
    logic [MASK_STEP_W-1:0] bits;
    for (int k = 0; k < MASK_STEP_W; k++) begin
      bits[k] = (base + k < VLEN) ? image[slot][(base+k)/8][(base+k)%8] : 1'b0;
    end
    return bits;
  endfunction

  // Checks of one write
  function automatic void check_write(input wr_req_t w);
    int slot, per_group, eb, group_index, elem;
    logic [63:0] seen;
    slot = int'(w.slot);
    if (!slots[slot].valid) begin
      fail($sformatf("write for idle slot %0d", slot));
      return;
    end
    if (w.kind != WR_FULL || !w.last) begin
      fail($sformatf("slot %0d: write kind %0d last %0d", slot, w.kind, w.last));
    end
    if (slots[slot].group_last[w.group])
      fail($sformatf("slot %0d wrote group %0d after its last write", slot, w.group));
    if (w.last) slots[slot].group_last[w.group] = 1'b1;
    eb = ew_bytes(slots[slot].dst_w);
    per_group = GROUP_BYTES / eb;
    group_index = int'(w.group) - 2 * slots[slot].vd;
    if (group_index < 0 || group_index >= 16) begin
      fail($sformatf("slot %0d: write to group %0d outside v%0d", slot, w.group, slots[slot].vd));
      return;
    end
    for (int k = 0; k < per_group; k++) begin
      bit any, all;
      any = 1'b0;
      all = 1'b1;
      for (int i = 0; i < eb; i++) begin
        any |= w.be[k*eb+i];
        all &= w.be[k*eb+i];
      end
      if (!any) continue;
      elem = group_index * per_group + k;
      if (!all) fail($sformatf("slot %0d element %0d partly enabled", slot, elem));
      if (elem >= MaxElems || !slots[slot].active[elem]) begin
        fail($sformatf(
             "slot %0d (%s): element %0d written but %s",
             slot,
             slots[slot].op,
             elem,
             (elem < slots[slot].vl) ? "masked off" : "in the tail"
             ));
        continue;
      end
      if (slots[slot].written[elem])
        fail($sformatf("slot %0d element %0d written twice", slot, elem));
      slots[slot].written[elem] = 1'b1;
      seen = 64'(w.data[k*slots[slot].dst_w+:64]);
      if (slots[slot].dst_w < 64) seen &= (64'd1 << slots[slot].dst_w) - 1;
      if (seen != 64'(slots[slot].expected[elem])) begin
        vec_t v;
        v = used[slots[slot].vec_index[elem]];
        fail($sformatf(
             "%s%s sew %0d rm %0d a %h b %h c %h: expected %h, seen %h (element %0d)",
             v.op,
             slots[slot].scalar ? ".vf" : ".vv",
             v.src_w,
             v.rm,
             v.a,
             v.b,
             v.c,
             v.result,
             seen,
             elem
             ));
      end
    end
  endfunction

  function automatic void check_completion(input cpl_t c);
    int slot;
    slot = int'(c.slot);
    if (!slots[slot].valid) begin
      fail($sformatf("completion of idle slot %0d", slot));
      return;
    end
    for (int other = 0; other < NUM_SLOTS; other++) begin
      if (slots[other].valid && slot_age[other] < slot_age[slot])
        fail($sformatf("slot %0d completed ahead of the older slot %0d", slot, other));
    end
    for (int i = 0; i < MaxElems; i++) begin
      if (slots[slot].active[i] && !slots[slot].written[i]) begin
        fail($sformatf(
             "slot %0d (%s vl %0d): completed before element %0d was written",
             slot,
             slots[slot].op,
             slots[slot].vl,
             i
             ));
        break;
      end
    end
    if (int'(c.fflags) != slots[slot].flags_or) begin
      fail($sformatf(
           "slot %0d (%s sew %0d rm %0d vl %0d): fflags expected %h, seen %h",
           slot,
           slots[slot].op,
           slots[slot].src_w,
           slots[slot].rm,
           slots[slot].vl,
           slots[slot].flags_or,
           c.fflags
           ));
    end
    for (int i = slots[slot].first_vec; i < slots[slot].first_vec + slots[slot].num_vecs; i++) begin
      checked_sets++;
      special_sets += used_special[i];
      if (filter_widen_subnormal) begin
        vec_t v;
        v = used[i];
        if (is_subnormal(v.a, 16) || is_subnormal(v.b, width_b(v))) subnormal_in[v.rm]++;
        if (is_subnormal(v.result, 32)) subnormal_out[v.rm]++;
      end
    end
    slots[slot].valid = 1'b0;
    free_slots.push_back(slot);
    insns_done++;
  endfunction

  // Per-element flags and active elements at the last pipeline stage
  function automatic void check_stage_flags();
    int slot, step, per_group, elem;
    slot = int'(dut.last_stage.slot);
    step = int'(dut.last_stage.step);
    if (!slots[slot].valid) begin
      fail($sformatf("last stage holds idle slot %0d", slot));
      return;
    end
    per_group = GROUP_BYTES / ew_bytes(slots[slot].dst_w);
    for (int k = 0; k < MASK_STEP_W; k++) begin
      bit want;
      elem = step * per_group + k;
      want = (k < per_group) && (elem < MaxElems) && slots[slot].active[elem];
      if (dut.last_stage.active[k] != want) begin
        fail($sformatf(
             "slot %0d step %0d: element %0d active %0d, expected %0d",
             slot,
             step,
             elem,
             dut.last_stage.active[k],
             want
             ));
      end
      if (want && int'(dut.elem_flags[k]) != slots[slot].exp_flags[elem]) begin
        vec_t v;
        v = used[slots[slot].vec_index[elem]];
        fail($sformatf(
             "%s%s sew %0d rm %0d a %h b %h c %h: flags expected %h, seen %h (element %0d)",
             v.op,
             slots[slot].scalar ? ".vf" : ".vv",
             v.src_w,
             v.rm,
             v.a,
             v.b,
             v.c,
             v.flags,
             dut.elem_flags[k],
             elem
             ));
      end
    end
  endfunction

  // Clocked model of the sequencer and register file

  int rq_count;
  longint first_rq_cycle;
  longint last_rq_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Dispatch
      if (disp_valid && disp_ready) begin
        disp_valid <= 1'b0;
      end
      if ((!disp_valid || disp_ready) && free_slots.size() != 0 &&
          (insn_limit == 0 || insns_made < insn_limit) && $urandom_range(
              99
          ) < disp_pct) begin
        uop_t uop;
        int   slot;
        free_slots.shuffle();
        slot = free_slots[0];
        if (make_insn(slot, uop)) begin
          void'(free_slots.pop_front());
          disp.slot  <= SLOT_W'(slot);
          disp.uop   <= uop;
          disp_valid <= 1'b1;
        end
      end

      // Requests
      if (rq_valid && rq_ready) begin
        pending_rq_t entry;
        entry.req = rq;
        entry.due = cycle + (rate_test ? 4 : $urandom_range(opnd_delay_max, 1));
        rq_queue.push_back(entry);
        if (rq_count == 0) first_rq_cycle = cycle;
        last_rq_cycle = cycle;
        rq_count++;
        if (!slots[rq.slot].valid) fail($sformatf("request for idle slot %0d", rq.slot));
      end
      rq_ready <= $urandom_range(99) < rq_pct;

      // Operands, in request order
      if (opnd_valid && !opnd_ready) fail("operands refused");
      opnd_valid <= 1'b0;
      if (rq_queue.size() != 0 && rq_queue[0].due <= cycle && (rate_test || $urandom_range(
              99
          ) >= opnd_gap_pct)) begin
        pending_rq_t entry;
        opnd_t beat;
        entry = rq_queue.pop_front();
        beat = '0;
        beat.slot = entry.req.slot;
        beat.ctx = entry.req.ctx;
        beat.a = select_operand(int'(entry.req.slot), entry.req.a, 0);
        beat.b = select_operand(int'(entry.req.slot), entry.req.b, 1);
        beat.c = select_operand(int'(entry.req.slot), entry.req.c, 2);
        if (entry.req.mask_valid) begin
          beat.mask = mask_bits_of(int'(entry.req.slot), int'(entry.req.mask_base));
        end
        opnd <= beat;
        opnd_valid <= 1'b1;
      end

      // Writes
      if (wr_valid && wr_ready) begin
        check_write(wr);
        last_progress <= cycle;
      end
      wr_ready <= $urandom_range(99) < wr_pct;

      // Completion
      if (cpl_valid) begin
        check_completion(cpl);
        last_progress <= cycle;
      end

      if (dut.pipe_valid_q[6]) check_stage_flags();
    end
  end

  // Test setup

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    disp_pct = 90;
    rq_pct = 85;
    opnd_gap_pct = 15;
    opnd_delay_max = 6;
    wr_pct = 85;
    vl0_pct = 4;
    vf_pct = 30;
    insn_limit = 0;
    empty_pattern = 1'b0;
    empty_run = 0;
    empty_behind = 0;
    insn_age = 0;
    case (test_name)
      "vectors": ;
      "stall": begin
        wr_pct = 8;
        rq_pct = 95;
        opnd_gap_pct = 5;
        insn_limit = 600;
      end
      "backpressure": begin
        disp_pct = 50;
        rq_pct = 50;
        opnd_gap_pct = 50;
        opnd_delay_max = 12;
        wr_pct = 50;
        insn_limit = 3000;
      end
      "vl0": begin
        vl0_pct = 40;
        insn_limit = 3000;
      end
      // Every write is checked for its last mark; this one adds write
      // backpressure, masks and vl 0 so the buffer drains in odd orders
      "write_last": begin
        wr_pct = 30;
        vl0_pct = 15;
        insn_limit = 2000;
      end
      // Completions in order behind LMUL 8 instructions, with the write port
      // held back so that they stay in flight
      "vl0_order": begin
        disp_pct = 100;
        wr_pct = 30;
        vl0_pct = 0;
        empty_pattern = 1'b1;
        insn_limit = 400;
      end
      "widen_subnormal": filter_widen_subnormal = 1'b1;
      "rate": begin
        rate_test = 1'b1;
        filter_macc = 1'b1;
        vf_pct = 100;
        disp_pct = 100;
        rq_pct = 100;
        wr_pct = 100;
        insn_limit = 40;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    part  = 0;
    parts = 1;
    if ($test$plusargs("part=")) begin
      string spec;
      void'($value$plusargs("part=%s", spec));
      if ($sscanf(spec, "%d/%d", part, parts) != 2 || parts < 1 || part >= parts) begin
        $display("TEST FAILED: bad +part=%s", spec);
        $finish;
      end
    end
    if (!$value$plusargs("vectors=%s", vec_path)) begin
      $display("TEST FAILED: no +vectors file");
      $finish;
    end
    vec_file = $fopen(vec_path, "r");
    if (vec_file == 0) begin
      $display("TEST FAILED: cannot open %s", vec_path);
      $finish;
    end

    for (int s = 0; s < NUM_SLOTS; s++) begin
      slots[s].valid = 1'b0;
      free_slots.push_back(s);
    end
    disp_valid = 1'b0;
    disp = '0;
    rq_ready = 1'b0;
    opnd_valid = 1'b0;
    opnd = '0;
    wr_ready = 1'b0;
    cycle = 0;
    last_progress = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Run until the vectors are used up and every instruction has completed
    forever begin
      @(posedge clk);
      if ((vec_done || (insn_limit != 0 && insns_made >= insn_limit)) && pending.size() == 0 &&
          insns_done == insns_made && !disp_valid)
        break;
      if (insn_limit != 0 && insns_made >= insn_limit && insns_done == insns_made && !disp_valid)
        break;
      if (cycle > CycleLimit) begin
        fail("cycle limit reached");
        break;
      end
      if (insns_done != insns_made && cycle - last_progress > StallLimit) begin
        fail($sformatf("no write or completion for %0d cycles", StallLimit));
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (rq_queue.size() != 0 || opnd_valid || wr_valid || cpl_valid)
      fail("unit not idle at the end");
    finish_test();
  end

  task automatic finish_test();
    string reason;
    reason = "";
    if (rate_test) begin
      longint span;
      span = last_rq_cycle - first_rq_cycle + 1;
      $display("rate: %0d requests in %0d cycles", rq_count, span);
      if (rq_count == 0 || span > rq_count + rq_count / 50)
        reason = "request rate below one step per cycle";
    end
    if (filter_widen_subnormal) begin
      for (int rm = 0; rm < 5; rm++) begin
        $display("rm %0d: %0d sets with subnormal inputs, %0d with subnormal results", rm,
                 subnormal_in[rm], subnormal_out[rm]);
        if (subnormal_in[rm] < 20 || subnormal_out[rm] < 5)
          reason = $sformatf("too few subnormal cases in rm %0d", rm);
      end
    end
    if (empty_pattern) begin
      $display("%0d empty instructions dispatched behind an older one", empty_behind);
      if (empty_behind < insn_limit / 4)
        reason = $sformatf("only %0d empty instructions met an older one", empty_behind);
    end
    $display("checked %0d sets, %0d special", checked_sets, special_sets);
    if (checked_sets == 0) reason = "no vector was checked";
    else if (special_sets * 100 < checked_sets * SpecialMinPct)
      reason = $sformatf("special sets below %0d percent", SpecialMinPct);
    if (errors != 0) reason = $sformatf("%0d mismatches or protocol errors", errors);
    if (reason == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", reason);
    $finish;
  endtask

endmodule
