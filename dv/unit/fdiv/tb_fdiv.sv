// Unit testbench of mvu_fdiv, standing in for the sequencer and register file

module tb_fdiv;
  import mvu_pkg::*;
  import mvu_ref_fp_pkg::fp_result_t;
  import mvu_ref_fp_pkg::fp_rec7;
  import mvu_ref_fp_pkg::fp_rsqrt7;

  localparam int CycleLimit = 50000000;
  localparam int StallLimit = 20000;
  localparam int MaxElems = 256;
  localparam int SpecialPercent = 30;
  localparam int RatePercent = 95;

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

  mvu_fdiv dut (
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

  // Vector sets
  typedef struct {
    string     op;
    int        src_w;
    int        dst_w;
    int        rm;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] result;
    bit [4:0]  flags;
    bit        special;
    int        line;
  } vec_t;

  vec_t vecs[$];

  // One instruction as the bench builds and checks it
  typedef struct {
    fdiv_op_e  op;
    int        sew;
    int        lmul_log;
    int        src_bits;
    int        dst_bits;
    int        width;
    bit        mask_dst;
    bit        narrow;
    bit        widen;
    bit        sext;
    int        vl;
    bit        vm;
    src_e      src_a;
    int        vd;
    int        vs1;
    int        vs2;
    int        src_regs;
    int        dst_regs;
    bit [63:0] scalar;
    frm_e      frm;
    bit        active[MaxElems];
    bit [63:0] exp_value[MaxElems];
    bit [4:0]  exp_flags[MaxElems];
    int        vec_index[MaxElems];
    bit [4:0]  fflags;
  } insn_t;

  // Test knobs
  string                 test_name;
  int                    seed;
  int                    rq_pct;
  int                    opnd_pct;
  int                    wr_pct;
  int                    disp_pct;
  int                    max_inflight;
  int                    vf_pct;
  int                    mask_pct;

  // Per-slot images: sources, v0, destination as written and as expected
  logic    [GROUP_W-1:0] img_a            [NUM_SLOTS] [NUM_GROUPS];
  logic    [GROUP_W-1:0] img_b            [NUM_SLOTS] [NUM_GROUPS];
  logic    [GROUP_W-1:0] img_v0           [NUM_SLOTS];
  logic    [GROUP_W-1:0] img_d            [NUM_SLOTS] [NUM_GROUPS];
  logic    [GROUP_W-1:0] exp_d            [NUM_SLOTS] [NUM_GROUPS];
  insn_t                 slot_insn        [NUM_SLOTS];
  bit                    slot_busy        [NUM_SLOTS];
  // Groups each slot has written, and whether their last write came
  bit                    group_last       [NUM_SLOTS][int];
  bit                    check_last;
  int                    slot_step        [NUM_SLOTS];
  longint                slot_age         [NUM_SLOTS];
  bit                    empty_pattern;
  int                    empty_run;
  int                    empty_behind;

  // Register file side
  op_req_t               req_queue        [        $];
  logic    [GROUP_W-1:0] held_a;
  logic    [GROUP_W-1:0] held_b;

  // Bookkeeping
  longint                cycle;
  longint                last_progress;
  int                    next_vec;
  int                    checked_sets;
  int                    special_sets;
  int                    mismatches;
  int                    dispatched;
  int                    completed;
  int                    inflight;
  int                    opnd_beats;
  longint                first_opnd_cycle;
  longint                last_opnd_cycle;
  bit                    pending_valid;
  insn_t                 pending;
  insn_t                 blank_insn;
  int                    pending_slot;
  string                 failure;
  bit                    fatal;
  bit                    vec_checked      [        $];

  function automatic int chance(int percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  // A protocol failure ends the run; a value mismatch is counted and the run goes on
  function automatic void note_failure(string reason);
    if (failure == "") failure = reason;
    fatal = 1'b1;
  endfunction

  function automatic void note_mismatch(string reason);
    mismatches++;
    if (failure == "") failure = reason;
  endfunction

  function automatic bit [63:0] width_mask(int bits);
    return bits >= 64 ? '1 : ((64'd1 << bits) - 1);
  endfunction

  // Operand classes for the special-set count: zero, subnormal, infinity,
  // NaN or within three binades of overflow; for integers zero, one, minus
  // one or a magnitude of at least 2^(n-2)
  function automatic bit fp_special(bit [63:0] bits, int width);
    int exp_w = width == 16 ? 5 : (width == 32 ? 8 : 11);
    int mant_w = width - 1 - exp_w;
    int biased = int'((bits >> mant_w) & width_mask(exp_w));
    return biased == 0 || biased >= (1 << exp_w) - 4;
  endfunction

  function automatic bit int_special(bit [63:0] bits, int width);
    bit [63:0] value = bits & width_mask(width);
    bit [63:0] magnitude = value[width-1] ? (-value) & width_mask(width) : value;
    return value == 0 || value == 1 || value == width_mask(
        width
    ) || magnitude >= (64'd1 << (width - 2));
  endfunction

  // Vector file

  function automatic void read_vectors(string path);
    int file;
    string text;
    int line_no;
    vec_t vec;
    string op;
    int fields;
    int src_w;
    int dst_w;
    int rm;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] c;
    bit [63:0] result;
    bit [63:0] flags;
    file = $fopen(path, "r");
    if (file == 0) begin
      note_failure($sformatf("cannot open %s", path));
      return;
    end
    line_no = 0;
    while ($fgets(
        text, file
    )) begin
      line_no++;
      if (text.len() < 3 || text[0] == "#") continue;
      fields =
          $sscanf(text, "%s %d %d %d %h %h %h %h %h", op, src_w, dst_w, rm, a, b, c, result, flags);
      if (fields != 9) begin
        note_failure($sformatf("bad vector line %0d: %s", line_no, text));
        continue;
      end
      vec.op = op;
      vec.src_w = src_w;
      vec.dst_w = dst_w;
      vec.rm = rm;
      vec.a = a;
      vec.b = b;
      vec.result = result;
      vec.flags = flags[4:0];
      vec.line = line_no;
      // The rate test measures the pipelined ops only, and the order test
      // puts divides and square roots ahead of its empty instructions
      if (test_name == "rate" && op inside {"div", "sqrt"}) continue;
      if (test_name == "vl0_order" && !(op inside {"div", "sqrt"})) continue;
      if (op inside {"i2f", "u2f"}) begin
        vec.special = int_special(a, src_w);
      end else begin
        vec.special = fp_special(a, src_w) ||
            (!(op inside {"sqrt", "rec7", "rsqrt7", "class", "f2i", "f2u", "f2f"}) &&
             fp_special(b, src_w));
      end
      vecs.push_back(vec);
      vec_checked.push_back(1'b0);
    end
    $fclose(file);
  endfunction

  // Instruction building

  function automatic bit same_shape(vec_t x, vec_t y);
    return x.op == y.op && x.src_w == y.src_w && x.dst_w == y.dst_w && x.rm == y.rm;
  endfunction

  function automatic vsew_e sew_code(int bits);
    unique case (bits)
      8: return SEW_8;
      16: return SEW_16;
      32: return SEW_32;
      default: return SEW_64;
    endcase
  endfunction

  function automatic int log2_int(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Op of the vector set; returns 1 for a form with a scalar operand
  function automatic bit choose_op(vec_t vec, ref insn_t in);
    bit vf;
    bit rtz;
    vf = chance(vf_pct);
    rtz = (vec.rm == 1) && (vec.op inside {"f2i", "f2u"}) && chance(50);
    in.widen = vec.dst_w > vec.src_w;
    in.narrow = vec.dst_w < vec.src_w;
    in.src_bits = vec.src_w;
    in.dst_bits = vec.dst_w;
    in.sew = in.narrow ? vec.dst_w : vec.src_w;
    in.width = in.widen ? vec.dst_w : vec.src_w;
    in.mask_dst = 1'b0;
    in.sext = 1'b0;
    unique case (vec.op)
      "div": begin
        in.op = FDIV_DIV;
        if (vf && chance(50)) in.op = FDIV_RDIV;
      end
      "sqrt": begin
        in.op = FDIV_SQRT;
        vf = 1'b0;
      end
      "rec7": begin
        in.op = FDIV_REC7;
        vf = 1'b0;
      end
      "rsqrt7": begin
        in.op = FDIV_RSQRT7;
        vf = 1'b0;
      end
      "class": begin
        in.op = FDIV_CLASS;
        vf = 1'b0;
      end
      "feq":   in.op = FDIV_MFEQ;
      "fne":   in.op = FDIV_MFNE;
      "flt":   in.op = FDIV_MFLT;
      "fle":   in.op = FDIV_MFLE;
      "fgt": begin
        in.op = FDIV_MFGT;
        vf = 1'b1;
      end
      "fge": begin
        in.op = FDIV_MFGE;
        vf = 1'b1;
      end
      "fmin":  in.op = FDIV_MIN;
      "fmax":  in.op = FDIV_MAX;
      "sgnj":  in.op = FDIV_SGNJ;
      "sgnjn": in.op = FDIV_SGNJN;
      "sgnjx": in.op = FDIV_SGNJX;
      "f2i", "f2u": begin
        vf = 1'b0;
        if (in.widen) begin
          in.op = vec.op == "f2i" ? (rtz ? FDIV_WCVT_RTZ_X_F : FDIV_WCVT_X_F) :
              (rtz ? FDIV_WCVT_RTZ_XU_F : FDIV_WCVT_XU_F);
        end else if (in.narrow) begin
          in.op = vec.op == "f2i" ? (rtz ? FDIV_NCVT_RTZ_X_F : FDIV_NCVT_X_F) :
              (rtz ? FDIV_NCVT_RTZ_XU_F : FDIV_NCVT_XU_F);
        end else begin
          in.op = vec.op == "f2i" ? (rtz ? FDIV_CVT_RTZ_X_F : FDIV_CVT_X_F) :
              (rtz ? FDIV_CVT_RTZ_XU_F : FDIV_CVT_XU_F);
        end
      end
      "i2f", "u2f": begin
        vf = 1'b0;
        in.sext = (vec.op == "i2f");
        if (in.widen) in.op = vec.op == "i2f" ? FDIV_WCVT_F_X : FDIV_WCVT_F_XU;
        else if (in.narrow) in.op = vec.op == "i2f" ? FDIV_NCVT_F_X : FDIV_NCVT_F_XU;
        else in.op = vec.op == "i2f" ? FDIV_CVT_F_X : FDIV_CVT_F_XU;
      end
      default: begin
        vf = 1'b0;
        if (in.widen) in.op = FDIV_WCVT_F_F;
        else in.op = (vec.rm == 6) ? FDIV_NCVT_ROD_F_F : FDIV_NCVT_F_F;
      end
    endcase
    in.mask_dst = in.op inside {FDIV_MFEQ, FDIV_MFNE, FDIV_MFLT, FDIV_MFLE, FDIV_MFGT, FDIV_MFGE};
    in.src_a = vf ? SRC_SCALAR :
        ((in.op inside {FDIV_DIV, FDIV_MIN, FDIV_MAX, FDIV_SGNJ, FDIV_SGNJN, FDIV_SGNJX} ||
          in.mask_dst) ? SRC_VEC : SRC_NONE);
    if (vec.rm == 6 || rtz) begin
      in.frm = frm_e'($urandom_range(4, 0));
    end else begin
      in.frm = frm_e'(vec.rm);
    end
    return vf;
  endfunction

  // Expected value of a set in this instruction
  function automatic void expect_set(ref insn_t in, int elem, vec_t vec);
    fp_result_t ref_result;
    in.exp_value[elem] = vec.result;
    in.exp_flags[elem] = vec.flags;
    if (in.op == FDIV_REC7) begin
      ref_result = fp_rec7(vec.a, vec.src_w, 3'(in.frm));
      in.exp_value[elem] = ref_result.value;
      in.exp_flags[elem] = ref_result.flags;
    end else if (in.op == FDIV_RSQRT7) begin
      ref_result = fp_rsqrt7(vec.a, vec.src_w);
      in.exp_value[elem] = ref_result.value;
      in.exp_flags[elem] = ref_result.flags;
    end
  endfunction

  function automatic void put_elem(ref logic [GROUP_W-1:0] image[NUM_GROUPS], int vreg, int bits,
                                   int elem, bit [63:0] value);
    int bit_index = elem * bits;
    int group = 2 * vreg + bit_index / GROUP_W;
    for (int k = 0; k < bits; k++) begin
      image[group][(bit_index%GROUP_W)+k] = value[k];
    end
  endfunction

  function automatic int pick_reg(int regs);
    return $urandom_range(NUM_VREGS / regs - 1, 0) * regs;
  endfunction

  // Build the next instruction from the sets at next_vec, with its images in slot
  function automatic void build_insn(int slot, ref insn_t in);
    vec_t first;
    bit   vf;
    int   lmul_max;
    int   vlmax;
    int   wide_bits;
    int   src_regs;
    int   dst_regs;
    int   used;
    int   vec_index;

    in = blank_insn;
    first = vecs[next_vec];
    vf = choose_op(first, in);

    wide_bits = in.width;
    lmul_max = 3 - log2_int(wide_bits / in.sew);
    in.lmul_log = int'($urandom_range(lmul_max + 1, 0)) - 1;
    if (in.sew == 64 && in.lmul_log < 0) in.lmul_log = 0;
    if (in.lmul_log < 0 && in.sew > 8 * (1 << (3 + in.lmul_log))) in.lmul_log = 0;
    vlmax = in.lmul_log >= 0 ? (VLEN / in.sew) << in.lmul_log : (VLEN / in.sew) >> -in.lmul_log;
    in.vl = chance(3) ? 0 : (chance(50) ? vlmax : $urandom_range(vlmax, 1));
    if (test_name == "rate" || (empty_pattern && empty_run == 0)) begin
      in.lmul_log = lmul_max;
      vlmax = (VLEN / in.sew) << in.lmul_log;
      in.vl = vlmax;
    end
    if (empty_pattern) begin
      if (empty_run > 0) begin
        in.vl = 0;
        empty_run--;
      end else begin
        empty_run = $urandom_range(3, 1);
      end
    end
    in.vm = !chance(mask_pct);

    src_regs = in.lmul_log + log2_int(in.src_bits) - log2_int(in.sew);
    dst_regs = in.lmul_log + log2_int(in.dst_bits) - log2_int(in.sew);
    src_regs = src_regs <= 0 ? 1 : 1 << src_regs;
    dst_regs = in.mask_dst ? 1 : (dst_regs <= 0 ? 1 : 1 << dst_regs);
    in.src_regs = src_regs;
    in.dst_regs = dst_regs;
    in.vs2 = pick_reg(src_regs);
    in.vs1 = pick_reg(in.lmul_log <= 0 ? 1 : 1 << in.lmul_log);
    in.vd = pick_reg(dst_regs);

    // Random register contents, so that untouched elements are checked too
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int word = 0; word < GROUP_W / 32; word++) begin
        img_a[slot][group][32*word+:32] = $urandom;
        img_b[slot][group][32*word+:32] = $urandom;
        img_d[slot][group][32*word+:32] = $urandom;
      end
    end
    for (int word = 0; word < GROUP_W / 32; word++) begin
      img_v0[slot][32*word+:32] = chance(30) ? $urandom :
          32'hffff_ffff ^ (32'd1 << $urandom_range(31, 0));
    end

    // Active elements take consecutive sets of one shape; a scalar form
    // repeats its one set over the whole instruction
    used = 0;
    vec_index = next_vec;
    for (int elem = 0; elem < in.vl; elem++) begin
      in.active[elem] = in.vm || img_v0[slot][elem];
      if (!in.active[elem]) continue;
      if (!vf || used == 0) begin
        if (vec_index >= vecs.size() || !same_shape(vecs[vec_index], first)) begin
          in.vl = elem;
          break;
        end
        vec_index++;
        used++;
      end
      in.vec_index[elem] = vec_index - 1;
      expect_set(in, elem, vecs[vec_index-1]);
      if (in.op == FDIV_RDIV) begin
        put_elem(img_b[slot], in.vs2, in.src_bits, elem, vecs[vec_index-1].b);
      end else begin
        put_elem(img_b[slot], in.vs2, in.src_bits, elem, vecs[vec_index-1].a);
        put_elem(img_a[slot], in.vs1, in.src_bits, elem, vecs[vec_index-1].b);
      end
    end
    for (int elem = in.vl; elem < MaxElems; elem++) in.active[elem] = 1'b0;
    if (vf) begin
      in.scalar = (in.op == FDIV_RDIV) ? first.a : first.b;
    end
    next_vec = vec_index;

    exp_d[slot] = img_d[slot];
    in.fflags = '0;
    for (int elem = 0; elem < in.vl; elem++) begin
      if (!in.active[elem]) continue;
      in.fflags |= in.exp_flags[elem];
      if (in.mask_dst) begin
        exp_d[slot][2*in.vd][elem] = in.exp_value[elem][0];
      end else begin
        put_elem(exp_d[slot], in.vd, in.dst_bits, elem, in.exp_value[elem]);
      end
    end
  endfunction

  function automatic uop_t make_uop(insn_t in);
    uop_t uop;
    uop = '0;
    uop.unit = UNIT_FDIV;
    uop.op = OP_W'(in.op);
    uop.sew = sew_code(in.sew);
    uop.lmul = in.lmul_log >= 0 ? vlmul_e'(in.lmul_log) : vlmul_e'(8 + in.lmul_log);
    uop.eew_d = sew_code(in.mask_dst ? in.sew : in.dst_bits);
    uop.eew_a = sew_code(in.sew);
    uop.eew_b = sew_code(in.src_bits);
    uop.mask_dst = in.mask_dst;
    uop.vl = VL_W'(in.vl);
    uop.vm = in.vm;
    uop.vta = 1'($urandom);
    uop.vma = 1'($urandom);
    uop.src_a = in.src_a;
    uop.vd = VREG_W'(in.vd);
    uop.vs1 = VREG_W'(in.vs1);
    uop.vs2 = VREG_W'(in.vs2);
    uop.scalar = in.scalar & width_mask(in.sew);
    uop.frm = in.frm;
    return uop;
  endfunction

  // Spreading of a narrow source, as the register file does it
  function automatic logic [GROUP_W-1:0] spread(logic [GROUP_W-1:0] group, opnd_sel_t sel);
    logic [GROUP_W-1:0] result;
    int src_bits;
    int dst_bits;
    int count;
    logic [63:0] value;
    if (sel.ratio == 0) return group;
    src_bits = 8 << sel.eew;
    dst_bits = src_bits << sel.ratio;
    count = (GROUP_W / src_bits) >> sel.ratio;
    result = '0;
    for (int elem = 0; elem < count; elem++) begin
      value = 64'(group[(int'(sel.part)*count+elem)*src_bits+:64] & width_mask(src_bits));
      if (sel.sext && value[src_bits-1]) value |= ~width_mask(src_bits);
      for (int k = 0; k < dst_bits; k++) result[elem*dst_bits+k] = value[k];
    end
    return result;
  endfunction

  function automatic void check_group(string what, int group, int vreg, int regs);
    if (group < 2 * vreg || group >= 2 * (vreg + regs)) begin
      note_failure($sformatf("%s group %0d outside v%0d..v%0d", what, group, vreg, vreg + regs - 1
                   ));
    end
  endfunction

  // Check one instruction at completion, element by element
  function automatic void check_insn(int slot, logic [4:0] fflags);
    insn_t in;
    int bits;
    logic [63:0] got;
    logic [63:0] want;
    bit bad;
    in   = slot_insn[slot];
    bits = in.mask_dst ? 1 : in.dst_bits;
    for (int elem = 0; elem < MaxElems; elem++) begin
      int bit_index = elem * bits;
      int group = 2 * in.vd + bit_index / GROUP_W;
      if (group >= NUM_GROUPS) break;
      got  = '0;
      want = '0;
      for (int k = 0; k < bits; k++) begin
        got[k]  = img_d[slot][group][(bit_index%GROUP_W)+k];
        want[k] = exp_d[slot][group][(bit_index%GROUP_W)+k];
      end
      if (got !== want) begin
        if (elem < in.vl && in.active[elem]) begin
          $display("MISMATCH %s line %0d elem %0d: a %h b %h rm %0d frm %0d expected %h got %h",
                   in.op.name(), vecs[in.vec_index[elem]].line, elem, vecs[in.vec_index[elem]].a,
                   vecs[in.vec_index[elem]].b, vecs[in.vec_index[elem]].rm, in.frm, want, got);
        end else begin
          $display("MISMATCH %s elem %0d not active (vl %0d): expected %h got %h", in.op.name(),
                   elem, in.vl, want, got);
        end
        note_mismatch("element mismatch");
      end
    end
    if (fflags !== in.fflags) begin
      $display("MISMATCH %s fflags expected %b got %b", in.op.name(), in.fflags, fflags);
      note_mismatch("fflags mismatch");
    end
    for (int elem = 0; elem < in.vl; elem++) begin
      if (in.active[elem] && !vec_checked[in.vec_index[elem]]) begin
        vec_checked[in.vec_index[elem]] = 1'b1;
        checked_sets++;
        if (vecs[in.vec_index[elem]].special) special_sets++;
      end
    end
  endfunction

  // Per-element flags of the step leaving the write stage
  function automatic void check_step_flags();
    int slot;
    int per_step;
    int base;
    insn_t in;
    slot = int'(dut.w_req_q.slot);
    in = slot_insn[slot];
    per_step = GROUP_W / in.width;
    base = slot_step[slot] * per_step;
    for (int elem = 0; elem < per_step; elem++) begin
      bit want_active = (base + elem < in.vl) && in.active[base+elem];
      if (dut.w_active_q[elem] !== want_active) begin
        $display("MISMATCH %s step %0d elem %0d active expected %0d got %0d", in.op.name(),
                 slot_step[slot], base + elem, want_active, dut.w_active_q[elem]);
        note_failure("active element mismatch");
      end else if (want_active && dut.w_elem_flags_q[elem] !== in.exp_flags[base+elem]) begin
        $display("MISMATCH %s line %0d elem %0d: a %h b %h flags expected %b got %b", in.op.name(),
                 vecs[in.vec_index[base+elem]].line, base + elem, vecs[in.vec_index[base+elem]].a,
                 vecs[in.vec_index[base+elem]].b, in.exp_flags[base+elem],
                 dut.w_elem_flags_q[elem]);
        note_mismatch("element flags mismatch");
      end
    end
    slot_step[slot]++;
  endfunction

  // Bench model of sequencer and register file, one synchronous process

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Dispatch
      if (disp_valid && disp_ready) begin
        if (pending.vl == 0) begin
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if (slot_busy[slot]) begin
              empty_behind++;
              break;
            end
          end
        end
        slot_age[pending_slot] = dispatched;
        slot_busy[pending_slot] = 1'b1;
        slot_insn[pending_slot] = pending;
        slot_step[pending_slot] = 0;
        pending_valid = 1'b0;
        dispatched++;
        inflight++;
        last_progress <= cycle;
      end
      if (!pending_valid && next_vec < vecs.size()) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          int candidate;
          candidate = (dispatched + slot) % NUM_SLOTS;
          if (!slot_busy[candidate] && inflight < max_inflight) begin
            build_insn(candidate, pending);
            pending_slot  = candidate;
            pending_valid = 1'b1;
            break;
          end
        end
      end
      disp_valid <= pending_valid && chance(disp_pct);
      disp.slot  <= SLOT_W'(pending_slot);
      disp.uop   <= make_uop(pending);

      // Requests
      if (rq_valid && rq_ready) begin
        insn_t in;
        in = slot_insn[rq.slot];
        if (!slot_busy[rq.slot]) note_failure("request from an idle slot");
        if (rq.b.valid) begin
          check_group("vs2", int'(rq.b.group), in.vs2, in.src_regs);
        end
        if (rq.a.valid) begin
          check_group("vs1", int'(rq.a.group), in.vs1, in.lmul_log <= 0 ? 1 : 1 << in.lmul_log);
        end
        if (rq.a.valid != (in.src_a == SRC_VEC)) note_failure("vs1 read does not match the op");
        if (rq.mask_valid != !in.vm) note_failure("v0 read does not match vm");
        req_queue.push_back(rq);
      end
      rq_ready <= chance(rq_pct);

      // Operands, in request order with random gaps
      if (opnd_valid && opnd_ready) begin
        opnd_beats++;
        if (first_opnd_cycle < 0) first_opnd_cycle = cycle;
        last_opnd_cycle = cycle;
        last_progress <= cycle;
      end
      if (!opnd_valid || opnd_ready) begin
        if (req_queue.size() > 0 && chance(opnd_pct)) begin
          op_req_t req;
          opnd_t   beat;
          req = req_queue.pop_front();
          beat = '0;
          beat.slot = req.slot;
          beat.ctx = req.ctx;
          if (req.a.valid) begin
            if (req.a.read) held_a = img_a[req.slot][req.a.group];
            beat.a = spread(held_a, req.a);
          end
          if (req.b.valid) begin
            if (req.b.read) held_b = img_b[req.slot][req.b.group];
            beat.b = spread(held_b, req.b);
          end
          beat.c = {8{$urandom}};
          if (req.mask_valid) beat.mask = img_v0[req.slot][req.mask_base+:MASK_STEP_W];
          else beat.mask = $urandom;
          opnd_valid <= 1'b1;
          opnd <= beat;
        end else begin
          opnd_valid <= 1'b0;
        end
      end

      // Writes
      if (wr_valid && wr_ready) begin
        insn_t in;
        in = slot_insn[wr.slot];
        last_progress <= cycle;
        if (!slot_busy[wr.slot]) note_failure("write from an idle slot");
        unique case (wr.kind)
          WR_FULL: begin
            check_group("vd", int'(wr.group), in.vd, in.dst_regs);
            for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
              if (wr.be[byte_index]) begin
                img_d[wr.slot][wr.group][8*byte_index+:8] = wr.data[8*byte_index+:8];
              end
            end
          end
          WR_NARROW: begin
            check_group("vd", int'(wr.group), in.vd, in.dst_regs);
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              for (int byte_index = 0; byte_index < 4; byte_index++) begin
                if (wr.be[8*lane+byte_index]) begin
                  img_d[wr.slot][wr.group][64*(2*wr.half+lane/2)+32*(lane%2)+8*byte_index+:8] =
                      wr.data[64*lane+8*byte_index+:8];
                end
              end
            end
          end
          WR_MASK: begin
            check_group("vd", int'(wr.group), in.vd, 1);
            for (int k = 0; k < 32; k++) begin
              if (wr.be[k]) img_d[wr.slot][wr.group][int'(wr.bit_offset)+k] = wr.data[k];
            end
          end
          default: note_failure("unknown write kind");
        endcase
        if (check_last && group_last[wr.slot].exists(int'(wr.group)) &&
            group_last[wr.slot][int'(wr.group)]) begin
          note_failure($sformatf("write to group %0d after its last write", wr.group));
        end
        group_last[wr.slot][int'(wr.group)] = wr.last;
        if (!in.mask_dst && wr.kind == WR_MASK) note_failure("mask write from a vector op");
        if (in.narrow != (wr.kind == WR_NARROW)) note_failure("write kind does not match the op");
      end
      wr_ready <= chance(wr_pct);

      // Element flags leave the write stage with the step
      if (dut.w_valid_q && dut.w_drain) check_step_flags();

      // Completion
      if (cpl_valid) begin
        if (!slot_busy[cpl.slot]) begin
          note_failure("completion of an idle slot");
        end else begin
          if (slot_step[cpl.slot] * (GROUP_W / slot_insn[cpl.slot].width) <
              slot_insn[cpl.slot].vl) begin
            note_failure("completion before every step left the write stage");
          end
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if (slot_busy[slot] && slot_age[slot] < slot_age[cpl.slot]) begin
              note_failure($sformatf(
                           "slot %0d completed ahead of the older slot %0d", cpl.slot, slot));
            end
          end
          check_insn(int'(cpl.slot), cpl.fflags);
          foreach (group_last[cpl.slot][group]) begin
            if (check_last && !group_last[cpl.slot][group]) begin
              note_failure($sformatf("group %0d written without a last write", group));
            end
          end
          group_last[cpl.slot].delete();
          slot_busy[cpl.slot] = 1'b0;
          completed++;
          inflight--;
        end
        last_progress <= cycle;
      end
    end
  end

  // Test selection and end of run

  initial begin
    string path;
    int rate_percent;
    if (!$value$plusargs("test=%s", test_name)) test_name = "vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failure = "";
    fatal = 1'b0;

    rq_pct = 40 + $urandom_range(60, 0);
    opnd_pct = 40 + $urandom_range(60, 0);
    wr_pct = 40 + $urandom_range(60, 0);
    disp_pct = 30 + $urandom_range(70, 0);
    max_inflight = 1 + $urandom_range(NUM_SLOTS - 1, 0);
    vf_pct = 20;
    mask_pct = 40;
    check_last = 1'b0;
    empty_pattern = 1'b0;
    empty_run = 0;
    empty_behind = 0;
    unique case (test_name)
      "vectors": ;
      // Completions in order behind long divides and square roots
      "vl0_order": begin
        disp_pct = 100;
        max_inflight = NUM_SLOTS;
        empty_pattern = 1'b1;
      end
      // Every group a slot writes ends with exactly one write marked last
      "write_last": check_last = 1'b1;
      "stall": begin
        rq_pct = 25;
        opnd_pct = 25;
        wr_pct = 15;
        max_inflight = NUM_SLOTS;
      end
      "rate": begin
        vf_pct = 0;
        rq_pct = 100;
        opnd_pct = 100;
        wr_pct = 100;
        disp_pct = 100;
        max_inflight = NUM_SLOTS;
        mask_pct = 0;
      end
      default:   note_failure($sformatf("unknown test %s", test_name));
    endcase

    // Without +vectors the bench streams a few sets of every listed op itself
    if (!$value$plusargs("vectors=%s", path)) begin
      path = $sformatf("/tmp/tb_fdiv_%s_%0d_%0d.txt", test_name, seed, $urandom);
      if ($system(
              $sformatf(
                  {"python3 dv/unit/fdiv/gen_fdiv_vectors.py --list ",
                             "dv/unit/fdiv/fpvec.list --count 12 --seed %0d > %s"},
                  seed,
                  path
              )
          ) != 0) begin
        note_failure("vector generator failed");
      end
      if (failure == "") read_vectors(path);
      void'($system({"rm -f ", path}));
    end else if (failure == "") begin
      read_vectors(path);
    end
    if (failure == "" && vecs.size() == 0) note_failure("no vector sets");

    disp_valid = 1'b0;
    disp = '0;
    rq_ready = 1'b0;
    opnd_valid = 1'b0;
    opnd = '0;
    wr_ready = 1'b0;
    cycle = 0;
    last_progress = 0;
    next_vec = 0;
    first_opnd_cycle = -1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) slot_busy[slot] = 1'b0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    while (!fatal && (next_vec < vecs.size() || pending_valid || inflight > 0)) begin
      @(posedge clk);
      if (cycle > CycleLimit) note_failure("cycle limit");
      if (cycle - last_progress > StallLimit) note_failure("no progress");
    end
    repeat (20) @(posedge clk);

    $display("checked %0d sets, %0d special", checked_sets, special_sets);
    if (mismatches > 0) $display("%0d mismatches", mismatches);
    if (failure == "" && checked_sets == 0) note_failure("no set was checked");
    if (failure == "" && special_sets * 100 < SpecialPercent * checked_sets) begin
      note_failure($sformatf("only %0d of %0d sets special", special_sets, checked_sets));
    end
    if (empty_pattern) begin
      $display("%0d empty instructions dispatched behind an older one", empty_behind);
      if (failure == "" && empty_behind < 20) begin
        note_failure($sformatf("only %0d empty instructions met an older one", empty_behind));
      end
    end
    if (failure == "" && test_name == "rate" && opnd_beats > 0) begin
      rate_percent = opnd_beats * 100 / int'(last_opnd_cycle - first_opnd_cycle + 1);
      $display("operand groups taken per cycle: %0d percent", rate_percent);
      if (rate_percent < RatePercent) begin
        note_failure($sformatf("%0d groups per 100 cycles, below %0d", rate_percent, RatePercent));
      end
    end
    if (failure == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", failure);
    $finish;
  end

endmodule
