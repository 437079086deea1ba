// Unit testbench of mvu_imul, standing in for the sequencer and register file

module tb_imul;
  import mvu_pkg::*;
  import imul_ref_pkg::*;

  localparam int GroupBytes = GROUP_BYTES;
  localparam int GroupBits = GROUP_W;
  localparam int CycleLimit = 400000;
  localparam int StallLimit = 5000;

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

  mvu_imul dut (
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

  // Test knobs
  string                          test_name;
  int                             seed;
  int                             num_insns;
  int                             disp_pct;
  int                             rq_pct;
  int                             opnd_pct;
  int                             opnd_delay_max;
  int                             wr_pct;
  bit                             dense;
  bit                             rate;
  bit                             divide_only;
  bit                             special_data;
  bit                             check_last;
  bit                             trace;
  bit                             empty_pattern;
  bit                             long_divide;

  // Register state in program order (model) and as the DUT wrote it (tb_vrf)
  imul_ref_model                  model;
  byte unsigned                   tb_vrf         [ VrfBytes];

  // Expected image, expected and seen write enables and scoreboard of each slot
  byte unsigned                   exp_vrf        [NUM_SLOTS] [VrfBytes];
  bit                             exp_en         [NUM_SLOTS] [ VrfBits];
  bit                             got_en         [NUM_SLOTS] [ VrfBits];
  bit                             slot_valid     [NUM_SLOTS];
  bit                             slot_reserved  [NUM_SLOTS];
  longint                         slot_age       [NUM_SLOTS];
  bit            [NUM_GROUPS-1:0] slot_dst       [NUM_SLOTS];
  bit            [NUM_GROUPS-1:0] slot_rd_pend   [NUM_SLOTS];
  bit            [NUM_GROUPS-1:0] slot_written   [NUM_SLOTS];
  bit            [NUM_GROUPS-1:0] slot_touched   [NUM_SLOTS];
  insn_t                          slot_insn      [NUM_SLOTS];
  bit                             slot_vxsat     [NUM_SLOTS];

  // Register file side
  typedef struct {
    opnd_t  data;
    longint ready_cycle;
  } opnd_entry_t;

  opnd_entry_t               opnd_queue           [$];
  logic        [GROUP_W-1:0] held_a;
  logic        [GROUP_W-1:0] held_b;
  logic        [GROUP_W-1:0] held_c;

  // Bookkeeping
  longint                    cycle;
  longint                    last_progress;
  int                        dispatched;
  int                        completed;
  longint                    dispatch_age;
  insn_t                     pending_insn;
  int                        pending_slot;
  bit                        disp_taken;
  bit                        opnd_taken;
  longint                    first_dispatch_cycle;
  longint                    last_complete_cycle;
  int                        writes_seen;
  int                        empty_run;
  int                        empty_behind;
  bit                        failed;

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
      $fatal(1);
    end
  endfunction

  function automatic int chance(int percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  // Instruction generation

  function automatic int reg_count(int emul_log);
    return emul_log <= 0 ? 1 : 1 << emul_log;
  endfunction

  function automatic int log2_int(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic bit overlaps(int first_a, int count_a, int first_b, int count_b);
    return first_a < first_b + count_b && first_b < first_a + count_a;
  endfunction

  function automatic int emul_log_of(insn_t in, int eew);
    return in.lmul_log + log2_int(eew) - log2_int(in.sew);
  endfunction

  function automatic int dst_regs(insn_t in);
    return reg_count(emul_log_of(in, dst_eew(in)));
  endfunction

  function automatic int src_regs(insn_t in);
    return reg_count(in.lmul_log);
  endfunction

  // Overlap of a destination and one source, as the register-group rules allow
  function automatic bit overlap_legal(insn_t in, int src, int src_count, int src_eew);
    int d_eew = dst_eew(in);
    int d_count = dst_regs(in);
    if (!overlaps(in.vd, d_count, src, src_count)) return 1'b1;
    if (d_eew == src_eew) return in.vd == src && d_count == src_count;
    return emul_log_of(in, src_eew) >= 0 && src == in.vd + d_count - src_count;
  endfunction

  function automatic bit registers_legal(insn_t in);
    if (!in.vm && overlaps(in.vd, dst_regs(in), 0, 1)) return 1'b0;
    if (!in.scalar_form && !overlap_legal(in, in.vs1, src_regs(in), in.sew)) return 1'b0;
    if (!overlap_legal(in, in.vs2, src_regs(in), in.sew)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_reg(int count);
    int span = dense ? 16 : NUM_VREGS;
    if (count > span) span = NUM_VREGS;
    return ($urandom_range(span / count - 1, 0)) * count;
  endfunction

  function automatic longint unsigned random_scalar();
    unique case ($urandom_range(
        4, 0
    ))
      0: return {$urandom, $urandom};
      1: return longint'(int'($urandom_range(31, 0)) - 16);
      2: return longint'($urandom_range(31, 0));
      3: return $urandom_range(1, 0) ? 64'hffff_ffff_ffff_ffff : 64'h0;
      default: return 64'h1 << $urandom_range(63, 0);
    endcase
  endfunction

  function automatic insn_t random_insn();
    insn_t in;
    forever begin
      int sew_log;
      int vlmax;
      int roll;

      in = '{default: 0, op: IMUL_MUL, vxrm: VXRM_RNU};
      in.op = imul_op_e'($urandom_range(int'(IMUL_SMUL), 0));
      if (divide_only || long_divide)
        in.op = imul_op_e'($urandom_range(int'(IMUL_REM), int'(IMUL_DIVU)));
      in.vxrm = vxrm_e'($urandom_range(3, 0));
      sew_log = $urandom_range(6, 3);
      in.sew = 1 << sew_log;
      in.lmul_log = long_divide ? 3 : int'($urandom_range(6, 0)) - 3;
      if (sew_log > in.lmul_log + 6) continue;
      if (is_widening(in.op) && (in.sew > 32 || in.lmul_log > 2)) continue;

      vlmax = (VLEN << (in.lmul_log + 3)) >> (sew_log + 3);
      roll  = $urandom_range(99, 0);
      if (long_divide) in.vl = vlmax;
      else if (roll < 4) in.vl = 0;
      else if (roll < 45) in.vl = vlmax;
      else in.vl = $urandom_range(vlmax, 1);

      in.vm = chance(50);
      in.scalar_form = (in.op == IMUL_WMACCUS) ? 1'b1 : chance(40);
      in.scalar = random_scalar();

      in.vd = pick_reg(dst_regs(in));
      in.vs1 = pick_reg(src_regs(in));
      in.vs2 = pick_reg(src_regs(in));
      if (chance(15)) in.vs2 = in.vd;
      if (!registers_legal(in)) continue;
      return in;
    end
  endfunction

  // A divide over a whole LMUL 8 group, then one to three with vl 0
  function automatic insn_t next_insn();
    insn_t in;
    if (rate) return rate_insn();
    if (!empty_pattern) return random_insn();
    if (empty_run > 0) begin
      empty_run--;
      in = random_insn();
      in.vl = 0;
      return in;
    end
    empty_run = $urandom_range(3, 1);
    long_divide = 1'b1;
    in = random_insn();
    long_divide = 1'b0;
    return in;
  endfunction

  // Independent LMUL 8 multiplies for the throughput check
  function automatic insn_t rate_insn();
    insn_t in = '{default: 0, op: IMUL_MUL, vxrm: VXRM_RNU};
    in.sew = 8 << $urandom_range(3, 0);
    in.lmul_log = 3;
    in.vl = VLEN * 8 / in.sew;
    in.vm = 1'b1;
    in.vd = 8;
    in.vs1 = 16;
    in.vs2 = 24;
    return in;
  endfunction

  function automatic vsew_e sew_code(int bits);
    return vsew_e'(log2_int(bits) - 3);
  endfunction

  function automatic vlmul_e lmul_code(int lmul_log);
    return lmul_log >= 0 ? vlmul_e'(lmul_log) : vlmul_e'(8 + lmul_log);
  endfunction

  function automatic bit [NUM_GROUPS-1:0] group_range(int vreg, int count);
    bit [NUM_GROUPS-1:0] groups = '0;
    for (int r = vreg; r < vreg + count; r++) begin
      groups[2*r]   = 1'b1;
      groups[2*r+1] = 1'b1;
    end
    return groups;
  endfunction

  // The micro-op as decode would build it
  // The micro-op as decode would build it
  function automatic uop_t to_uop(insn_t in);
    uop_t uop = '0;
    uop.unit = UNIT_IMUL;
    uop.op = OP_W'(in.op);
    uop.sew = sew_code(in.sew);
    uop.lmul = lmul_code(in.lmul_log);
    uop.eew_d = sew_code(dst_eew(in));
    uop.eew_a = sew_code(in.sew);
    uop.eew_b = sew_code(in.sew);
    uop.vl = VL_W'(in.vl);
    uop.vm = in.vm;
    uop.vta = chance(50);
    uop.vma = chance(50);
    uop.src_a = in.scalar_form ? SRC_SCALAR : SRC_VEC;
    uop.vd = VREG_W'(in.vd);
    uop.vs1 = VREG_W'(in.vs1);
    uop.vs2 = VREG_W'(in.vs2);
    uop.scalar = in.scalar;
    uop.frm = FRM_RNE;
    uop.vxrm = in.vxrm;
    uop.wr_groups = group_range(in.vd, dst_regs(in));
    if (!in.scalar_form) uop.rd_groups |= group_range(in.vs1, src_regs(in));
    uop.rd_groups |= group_range(in.vs2, src_regs(in));
    if (reads_vd(in.op)) uop.rd_groups |= group_range(in.vd, dst_regs(in));
    if (!in.vm) uop.rd_groups |= group_range(0, 1);
    return uop;
  endfunction

  function automatic string describe(insn_t in);
    return $sformatf(
        "%s sew %0d lmul_log %0d vl %0d vm %0d scalar %0d (%0h) vd %0d vs1 %0d vs2 %0d vxrm %0d",
        in.op.name(),
        in.sew,
        in.lmul_log,
        in.vl,
        in.vm,
        in.scalar_form,
        in.scalar,
        in.vd,
        in.vs1,
        in.vs2,
        in.vxrm
    );
  endfunction

  // Register file behaviour

  function automatic logic [GROUP_W-1:0] read_group(int group);
    logic [GROUP_W-1:0] data;
    for (int k = 0; k < GroupBytes; k++) data[8*k+:8] = tb_vrf[group*GroupBytes+k];
    return data;
  endfunction

  // Narrow source elements of one part, each placed at its wide position
  function automatic logic [GROUP_W-1:0] spread(logic [GROUP_W-1:0] raw, opnd_sel_t sel);
    logic [GROUP_W-1:0] result = '0;
    int src_bits = 8 << sel.eew;
    int dst_bits = src_bits << sel.ratio;
    int count = (GroupBits / src_bits) >> sel.ratio;
    if (sel.ratio == 0) return raw;
    for (int k = 0; k < count; k++) begin
      longint unsigned value = 0;
      for (int b = 0; b < src_bits; b++) value[b] = raw[(int'(sel.part)*count+k)*src_bits+b];
      if (sel.sext) value = longint'(sext(value, src_bits));
      for (int b = 0; b < dst_bits; b++) result[k*dst_bits+b] = value[b];
    end
    return result;
  endfunction

  function automatic logic [GROUP_W-1:0] operand(opnd_sel_t sel, ref logic [GROUP_W-1:0] held);
    if (!sel.valid) return '0;
    if (sel.read) held = read_group(int'(sel.group));
    return spread(held, sel);
  endfunction

  // Scoreboard rule for a request of one slot against every older slot
  function automatic bit request_clear(op_req_t r);
    int s = int'(r.slot);
    if (!slot_valid[s]) return 1'b1;
    for (int t = 0; t < NUM_SLOTS; t++) begin
      if (!slot_valid[t] || t == s || slot_age[t] > slot_age[s]) continue;
      if (r.a.valid && r.a.read && slot_dst[t][r.a.group] && !slot_written[t][r.a.group]) return 0;
      if (r.b.valid && r.b.read && slot_dst[t][r.b.group] && !slot_written[t][r.b.group]) return 0;
      if (r.c.valid && r.c.read && slot_dst[t][r.c.group] && !slot_written[t][r.c.group]) return 0;
      if (r.mask_valid) begin
        int g = int'(r.mask_base) / GroupBits;
        if (slot_dst[t][g] && !slot_written[t][g]) return 0;
      end
      if (r.dst_valid) begin
        if (slot_dst[t][r.dst_group] && !slot_written[t][r.dst_group]) return 0;
        if (slot_rd_pend[t][r.dst_group]) return 0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void accept_request(op_req_t r);
    opnd_entry_t entry;
    int s = int'(r.slot);
    if (!slot_valid[s]) fail($sformatf("request from idle slot %0d", s));
    entry.data = '0;
    entry.data.slot = r.slot;
    entry.data.ctx = r.ctx;
    entry.data.a = operand(r.a, held_a);
    entry.data.b = operand(r.b, held_b);
    entry.data.c = operand(r.c, held_c);
    if (r.mask_valid) begin
      for (int k = 0; k < MASK_STEP_W; k++) begin
        int position = int'(r.mask_base) + k;
        entry.data.mask[k] = position < VLEN ? tb_vrf[position/8][position%8] : 1'b0;
      end
    end
    entry.ready_cycle = cycle + 1 + $urandom_range(opnd_delay_max, 0);
    opnd_queue.push_back(entry);

    if (r.a.valid && r.a.last) slot_rd_pend[s][r.a.group] = 1'b0;
    if (r.b.valid && r.b.last) slot_rd_pend[s][r.b.group] = 1'b0;
    if (r.c.valid && r.c.last) slot_rd_pend[s][r.c.group] = 1'b0;
    if (r.mask_valid && r.mask_last) slot_rd_pend[s][int'(r.mask_base)/GroupBits] = 1'b0;
  endfunction

  function automatic void write_bit(int s, int position, bit value);
    if (!exp_en[s][position])
      fail($sformatf(
           "slot %0d wrote bit %0d (v%0d byte %0d) outside its active elements",
           s,
           position,
           position / (VLENB * 8),
           (position / 8) % VLENB
           ));
    if (exp_vrf[s][position/8][position%8] != value)
      fail($sformatf(
           "slot %0d bit %0d (v%0d byte %0d) is %0d, expected %0d: %s",
           s,
           position,
           position / (VLENB * 8),
           (position / 8) % VLENB,
           value,
           !value,
           describe(
               slot_insn[s]
           )
           ));
    got_en[s][position] = 1'b1;
    tb_vrf[position/8][position%8] = value;
  endfunction

  function automatic void accept_write(wr_req_t w);
    int s = int'(w.slot);
    int base = int'(w.group) * GroupBits;
    if (!slot_valid[s]) fail($sformatf("write from idle slot %0d", s));
    if (!slot_dst[s][w.group]) fail($sformatf("slot %0d wrote group %0d outside vd", s, w.group));
    if (check_last && slot_written[s][w.group])
      fail($sformatf("slot %0d wrote group %0d after its last write", s, w.group));
    slot_touched[s][w.group] = 1'b1;
    writes_seen++;
    unique case (w.kind)
      WR_FULL: begin
        for (int p = 0; p < GroupBytes; p++) begin
          if (w.be[p]) for (int b = 0; b < 8; b++) write_bit(s, base + 8 * p + b, w.data[8*p+b]);
        end
      end
      WR_NARROW: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (w.be[8*lane+4+:4] != '0) fail("narrow write enables the upper half of a lane");
          for (int t = 0; t < 4; t++) begin
            int p = 16 * int'(w.half) + 4 * lane + t;
            if (w.be[8*lane+t])
              for (int b = 0; b < 8; b++) write_bit(s, base + 8 * p + b, w.data[64*lane+8*t+b]);
          end
        end
      end
      WR_MASK: begin
        for (int k = 0; k < 32; k++) begin
          if (w.be[k]) begin
            if (int'(w.bit_offset) + k >= GroupBits) fail("mask write runs past its group");
            write_bit(s, base + int'(w.bit_offset) + k, w.data[k]);
          end
        end
      end
      default: fail("unknown write kind");
    endcase
    if (w.last) slot_written[s][w.group] = 1'b1;
  endfunction

  function automatic void accept_completion(cpl_t c);
    int s = int'(c.slot);
    if (!slot_valid[s]) fail($sformatf("completion from idle slot %0d", s));
    if (c.fflags != '0 || c.scalar != '0) fail("completion carries flags or a scalar");
    for (int t = 0; t < NUM_SLOTS; t++) begin
      if (slot_valid[t] && slot_age[t] < slot_age[s])
        fail($sformatf(
             "slot %0d completed ahead of the older slot %0d: %s", s, t, describe(slot_insn[s])));
    end
    if (c.vxsat != slot_vxsat[s])
      fail($sformatf(
           "slot %0d completed with vxsat %0d, expected %0d: %s",
           s,
           c.vxsat,
           slot_vxsat[s],
           describe(
               slot_insn[s]
           )
           ));
    if (check_last && (slot_touched[s] & ~slot_written[s]) != '0)
      fail($sformatf(
           "slot %0d completed with groups %h written without a last write: %s",
           s,
           slot_touched[s] & ~slot_written[s],
           describe(
               slot_insn[s]
           )
           ));
    for (int position = 0; position < VrfBits; position++) begin
      if (exp_en[s][position] != got_en[s][position])
        fail($sformatf(
             "slot %0d completed with bit %0d (v%0d byte %0d) %s: %s",
             s,
             position,
             position / (VLENB * 8),
             (position / 8) % VLENB,
             exp_en[s][position] ? "unwritten" : "written",
             describe(
                 slot_insn[s]
             )
             ));
    end
    slot_valid[s] = 1'b0;
    slot_reserved[s] = 1'b0;
    completed++;
    last_complete_cycle = cycle;
    last_progress = cycle;
  endfunction

  function automatic void accept_dispatch();
    int s = pending_slot;
    if (pending_insn.vl == 0) begin
      for (int t = 0; t < NUM_SLOTS; t++) begin
        if (slot_valid[t]) begin
          empty_behind++;
          break;
        end
      end
    end
    model.execute(pending_insn);
    exp_vrf[s] = model.vrf;
    exp_en[s] = model.touched;
    slot_vxsat[s] = model.vxsat;
    for (int i = 0; i < VrfBits; i++) got_en[s][i] = 1'b0;
    slot_valid[s] = 1'b1;
    slot_age[s] = dispatch_age++;
    slot_dst[s] = disp.uop.wr_groups;
    slot_rd_pend[s] = disp.uop.rd_groups;
    slot_written[s] = '0;
    slot_touched[s] = '0;
    slot_insn[s] = pending_insn;
    if (dispatched == 0) first_dispatch_cycle = cycle;
    dispatched++;
    last_progress = cycle;
  endfunction

  // Sample every handshake at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (trace) begin
        if (rq_valid && rq_ready)
          $display(
              "%0d request slot %0d ctx %0h a %p b %p mask %0d/%0d/%0d dst %0d",
              cycle,
              rq.slot,
              rq.ctx,
              rq.a,
              rq.b,
              rq.mask_valid,
              rq.mask_base,
              rq.mask_last,
              rq.dst_group
          );
        if (wr_valid && wr_ready)
          $display(
              "%0d write slot %0d group %0d kind %s be %h last %0d",
              cycle,
              wr.slot,
              wr.group,
              wr.kind.name(),
              wr.be,
              wr.last
          );
        if (cpl_valid) $display("%0d complete slot %0d", cycle, cpl.slot);
        if (disp_valid && disp_ready)
          $display("%0d dispatch slot %0d: %s", cycle, pending_slot, describe(pending_insn));
      end
      if (rq_valid && rq_ready) accept_request(rq);
      if (wr_valid && wr_ready) accept_write(wr);
      if (cpl_valid) accept_completion(cpl);
      if (disp_valid && disp_ready) begin
        accept_dispatch();
        disp_taken = 1'b1;
      end
      if (opnd_valid && opnd_ready) begin
        void'(opnd_queue.pop_front());
        opnd_taken = 1'b1;
      end
      if (cycle > CycleLimit) fail("cycle limit reached");
      if (cycle - last_progress > StallLimit) fail("no progress");
    end
  end

  // Drive the inputs at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (disp_taken) begin
        disp_valid <= 1'b0;
        disp_taken = 1'b0;
      end else if (!disp_valid && dispatched < num_insns && chance(disp_pct)) begin
        int free_slots[$];
        free_slots.delete();
        for (int t = 0; t < NUM_SLOTS; t++) if (!slot_reserved[t]) free_slots.push_back(t);
        if (free_slots.size() > 0) begin
          pending_slot = free_slots[$urandom_range(free_slots.size()-1, 0)];
          pending_insn = next_insn();
          slot_reserved[pending_slot] = 1'b1;
          disp_valid <= 1'b1;
          disp.slot  <= SLOT_W'(pending_slot);
          disp.uop   <= to_uop(pending_insn);
        end
      end

      rq_ready <= rq_valid && chance(rq_pct) && request_clear(rq);
      wr_ready <= chance(wr_pct);

      if (!opnd_valid || opnd_taken) begin
        opnd_taken = 1'b0;
        if (opnd_queue.size() > 0 && opnd_queue[0].ready_cycle <= cycle && chance(opnd_pct)) begin
          opnd_valid <= 1'b1;
          opnd <= opnd_queue[0].data;
        end else begin
          opnd_valid <= 1'b0;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));

    num_insns = 500;
    disp_pct = 70;
    rq_pct = 75;
    opnd_pct = 75;
    opnd_delay_max = 3;
    wr_pct = 75;
    dense = 1'b0;
    rate = 1'b0;
    divide_only = 1'b0;
    special_data = 1'b0;
    check_last = 1'b0;
    empty_pattern = 1'b0;
    long_divide = 1'b0;
    unique case (test_name)
      "random": ;
      // Every group a slot writes ends with exactly one write marked last
      "write_last": begin
        check_last = 1'b1;
        wr_pct = 40;
      end
      "stall": begin
        num_insns = 300;
        rq_pct = 30;
        opnd_pct = 30;
        wr_pct = 25;
        opnd_delay_max = 6;
      end
      "dense": begin
        num_insns = 600;
        dense = 1'b1;
        disp_pct = 100;
      end
      "stream": begin
        num_insns = 800;
        disp_pct = 100;
        rq_pct = 100;
        opnd_pct = 100;
        wr_pct = 100;
        opnd_delay_max = 0;
      end
      "divide": begin
        num_insns = 150;
        divide_only = 1'b1;
        special_data = 1'b1;
      end
      "edge": begin
        num_insns = 400;
        special_data = 1'b1;
      end
      "rate": begin
        num_insns = 40;
        disp_pct = 100;
        rq_pct = 100;
        opnd_pct = 100;
        wr_pct = 100;
        opnd_delay_max = 0;
        rate = 1'b1;
      end
      // Completions in order behind long divides, with the write port held
      // back so that they stay in flight
      "vl0_order": begin
        num_insns = 200;
        disp_pct = 100;
        wr_pct = 40;
        empty_pattern = 1'b1;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    model = new();
    // Edge data: zero, all ones and the extreme signed values in most bytes
    foreach (model.vrf[i]) begin
      byte unsigned special[5] = '{8'h00, 8'hff, 8'h80, 8'h7f, 8'h01};
      model.vrf[i] = byte'($urandom);
      if (special_data && chance(60)) model.vrf[i] = special[$urandom_range(4, 0)];
      tb_vrf[i] = model.vrf[i];
    end

    disp_valid = 1'b0;
    disp = '0;
    rq_ready = 1'b0;
    opnd_valid = 1'b0;
    opnd = '0;
    wr_ready = 1'b0;
    cycle = 0;
    last_progress = 0;
    dispatched = 0;
    completed = 0;
    dispatch_age = 0;
    disp_taken = 1'b0;
    opnd_taken = 1'b0;
    writes_seen = 0;
    empty_run = 0;
    empty_behind = 0;
    failed = 1'b0;
    foreach (slot_valid[t]) begin
      slot_valid[t] = 1'b0;
      slot_reserved[t] = 1'b0;
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    wait (completed == num_insns);
    repeat (10) @(posedge clk);

    if (wr_valid || cpl_valid || rq_valid || opnd_queue.size() != 0)
      fail("traffic after the last completion");
    foreach (tb_vrf[i]) begin
      if (tb_vrf[i] != model.vrf[i])
        fail($sformatf(
             "final v%0d byte %0d is %02x, expected %02x",
             i / VLENB,
             i % VLENB,
             tb_vrf[i],
             model.vrf[i]
             ));
    end

    // A stream of LMUL 8 multiplies must keep the write port busy
    if (rate) begin
      longint span;
      span = last_complete_cycle - first_dispatch_cycle;
      $display("rate: %0d group writes in %0d cycles", writes_seen, span);
      if (span * 100 > longint'(writes_seen) * 105 + 2000)
        fail($sformatf("%0d writes took %0d cycles", writes_seen, span));
    end

    // Enough empty instructions must have met an older one still in flight
    if (empty_pattern) begin
      $display("%0d empty instructions dispatched behind an older one", empty_behind);
      if (empty_behind < num_insns / 4)
        fail($sformatf("only %0d empty instructions met an older one", empty_behind));
    end

    $display("%0d instructions, %0d writes, %0d cycles", completed, writes_seen, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
