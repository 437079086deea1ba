// Unit testbench of the sequencer with models of issue, units, LSU and register file
`timescale 1ns / 1ps

module tb_seq;
  import mvu_pkg::*;

  localparam int ClockPeriod = 10;

  // DUT ports
  logic                        clk;
  logic                        rst_n;
  logic                        disp_valid;
  logic                        disp_ready;
  uop_t                        disp_uop;
  logic        [   SLOT_W-1:0] disp_slot;
  slot_info_t                  slot_info       [NUM_SLOTS];
  commit_ptr_t                 commit_ptr;
  logic                        retire_valid;
  logic        [   SLOT_W-1:0] retire_slot;
  logic                        kill;
  flush_t                      flush;
  logic        [NUM_UNITS-1:0] unit_disp_valid;
  logic        [NUM_UNITS-1:0] unit_disp_ready;
  disp_t                       unit_disp;
  logic        [   NUM_RQ-1:0] rq_valid;
  logic        [   NUM_RQ-1:0] rq_ready;
  op_req_t                     rq              [   NUM_RQ];
  logic        [   NUM_RQ-1:0] vrf_rq_valid;
  logic        [   NUM_RQ-1:0] vrf_rq_ready;
  op_req_t                     vrf_rq          [   NUM_RQ];
  logic        [NUM_SLOTS-1:0] slot_older      [NUM_SLOTS];
  wr_done_t                    wr_done         [   NUM_WP];
  rd_done_t                    rd_done         [   NUM_RQ];
  logic        [   NUM_WP-1:0] cpl_valid;
  cpl_t                        cpl             [   NUM_WP];
  logic                        prepass_valid;
  prepass_t                    prepass;
  logic                        moved_valid;
  logic        [   SLOT_W-1:0] moved_slot;
  logic                        mem_idle;

  mvu_seq dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .disp_valid_i     (disp_valid),
      .disp_ready_o     (disp_ready),
      .disp_uop_i       (disp_uop),
      .disp_slot_o      (disp_slot),
      .slot_info_o      (slot_info),
      .commit_ptr_o     (commit_ptr),
      .retire_valid_i   (retire_valid),
      .retire_slot_i    (retire_slot),
      .kill_i           (kill),
      .flush_o          (flush),
      .unit_disp_valid_o(unit_disp_valid),
      .unit_disp_ready_i(unit_disp_ready),
      .unit_disp_o      (unit_disp),
      .rq_valid_i       (rq_valid),
      .rq_ready_o       (rq_ready),
      .rq_i             (rq),
      .vrf_rq_valid_o   (vrf_rq_valid),
      .vrf_rq_ready_i   (vrf_rq_ready),
      .vrf_rq_o         (vrf_rq),
      .slot_older_o     (slot_older),
      .wr_done_i        (wr_done),
      .rd_done_i        (rd_done),
      .cpl_valid_i      (cpl_valid),
      .cpl_i            (cpl),
      .prepass_valid_i  (prepass_valid),
      .prepass_i        (prepass),
      .moved_valid_i    (moved_valid),
      .moved_slot_i     (moved_slot),
      .mem_idle_o       (mem_idle)
  );

  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // ------------------------------------------------------------------
  // Instruction and step records
  // ------------------------------------------------------------------
  typedef class insn_c;

  // One operand request of a unit and the group write that follows it. order is
  // the data group of a memory step, which the pre-pass frontier gates.
  class step_c;
    insn_c insn;
    op_req_t req;
    int rq = 0;
    int order = 0;
    bit write = 0;
    int wp = 0;
    int wr_group = 0;
    bit wr_last = 0;
    int ready_at = 0;
    int present_at = -1;
    int forward_at = -1;
    bit forwarded = 0;
    bit done = 0;
  endclass

  // One instruction, with its plan (steps, pre-pass result) and its progress
  class insn_c;
    int id = 0;
    string name;
    uop_t uop;
    int unit = 0;
    int slot = -1;
    bit mem = 0;
    bit store = 0;
    logic [63:0] rd_groups = '0;
    logic [63:0] wr_groups = '0;
    step_c steps[$];
    int orders = 0;
    // Completes only after this one, as a unit's in-order completion queue does
    insn_c behind = null;

    // Pre-pass plan
    pp_kind_e pp_kind;
    int limit = 0;
    int partial = 0;
    int pp_delay = 0;
    cause_e cause;
    logic [63:0] tval = '0;
    int elem = 0;

    // Completion values
    logic [4:0] fflags = '0;
    logic vxsat = '0;
    logic [63:0] scalar = '0;

    // Progress
    bit dispatched = 0;
    bit retired = 0;
    bit complete = 0;
    bit flushed = 0;
    bit freed = 0;
    bit pp_done = 0;
    bit fault = 0;
    bit trim = 0;
    bit moved = 0;
    bit moved_sent = 0;
    bit moved_queued = 0;
    int moved_at = 0;
    bit survived = 0;
    bit cpl_queued = 0;
    int pp_ready_at = -1;
    int steps_left = 0;
    int cpl_at = 0;
    logic [63:0] written = '0;
    logic [63:0] released = '0;
  endclass

  // Model of everything around the sequencer, with the checks
  class seq_model;
    localparam int CycleLimit = 400000;
    localparam int StallLimit = 5000;
    localparam int NumCompute = 5;

    // ------------------------------------------------------------------
    // Random numbers (xorshift, so a seed gives the same run everywhere)
    // ------------------------------------------------------------------
    longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

    function automatic int unsigned rnd(int unsigned range);
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return (range == 0) ? 0 : int'(rng_state[47:16] % range);
    endfunction

    function automatic int rnd_between(int low, int high);
      return low + int'(rnd(high - low + 1));
    endfunction

    function automatic bit chance(int percent);
      return rnd(100) < percent;
    endfunction

    function automatic logic [63:0] rnd64();
      return {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    endfunction

    // Copies of the DUT ports, inputs driven by the model and outputs sampled
    logic disp_valid = '0;
    logic disp_ready = '0;
    uop_t disp_uop;
    logic [SLOT_W-1:0] disp_slot = '0;
    slot_info_t slot_info[NUM_SLOTS];
    commit_ptr_t commit_ptr;
    logic retire_valid = '0;
    logic [SLOT_W-1:0] retire_slot = '0;
    // kill_in is the kill_i port; kill marks the flush cycle, the cycle after it
    logic kill_in = '0;
    logic kill = '0;
    flush_t flush;
    logic [NUM_UNITS-1:0] unit_disp_valid = '0;
    logic [NUM_UNITS-1:0] unit_disp_ready = '0;
    disp_t unit_disp;
    logic [NUM_RQ-1:0] rq_valid = '0;
    logic [NUM_RQ-1:0] rq_ready = '0;
    op_req_t rq[NUM_RQ];
    logic [NUM_RQ-1:0] vrf_rq_valid = '0;
    logic [NUM_RQ-1:0] vrf_rq_ready = '0;
    op_req_t vrf_rq[NUM_RQ];
    logic [NUM_SLOTS-1:0] slot_older[NUM_SLOTS];
    wr_done_t wr_done[NUM_WP];
    rd_done_t rd_done[NUM_RQ];
    logic [NUM_WP-1:0] cpl_valid = '0;
    cpl_t cpl[NUM_WP];
    logic prepass_valid = '0;
    prepass_t prepass;
    logic moved_valid = '0;
    logic [SLOT_W-1:0] moved_slot = '0;
    logic mem_idle = '0;

    // Requester and write port of every unit
    function automatic int unit_rq(int unit);
      case (unit)
        UNIT_IALU: return RQ_IALU;
        UNIT_IMUL: return RQ_IMUL;
        UNIT_FMA:  return RQ_FMA;
        UNIT_FDIV: return RQ_FDIV;
        UNIT_PERM: return RQ_PERM;
        default:   return RQ_LDW;
      endcase
    endfunction

    function automatic int unit_wp(int unit);
      case (unit)
        UNIT_IALU: return WP_IALU;
        UNIT_IMUL: return WP_IMUL;
        UNIT_FMA:  return WP_FMA;
        UNIT_FDIV: return WP_FDIV;
        UNIT_PERM: return WP_PERM;
        default:   return WP_LSD;
      endcase
    endfunction

    // ------------------------------------------------------------------
    // Test knobs
    // ------------------------------------------------------------------
    int num_insns = 1500;
    int p_issue = 80;
    int p_unit_ready = 80;
    int p_vrf_ready = 80;
    int p_present = 85;
    int p_retire = 80;
    int p_mem = 30;
    int p_fault = 3;
    int p_trim = 5;
    int p_partial = 20;
    int p_kill_permille = 0;
    int read_delay_max = 2;
    int pp_delay_min = 1;
    int pp_delay_max = 12;
    int store_resp_max = 10;
    int unit_cap = 4;
    int lat_min[NUM_WP] = '{1, 3, 5, 2, 2, 1};
    int lat_max[NUM_WP] = '{3, 5, 7, 14, 6, 4};
    int write_gap[NUM_WP] = '{0, 0, 0, 0, 0, 0};
    bit random_program = 1'b1;
    bit allow_high_regs = 1'b1;

    // ------------------------------------------------------------------
    // Model state
    // ------------------------------------------------------------------
    int cycle = 0;
    int next_id = 0;
    int generated = 0;
    int last_progress = 0;
    int last_kill = -100;
    int kill_at = -1;
    bit kill_pending = 0;
    insn_c kill_on_move = null;
    int resume_at = 0;
    bit trap_pending = 0;
    int failures = 0;
    string test_name;

    insn_c backlog[$];
    insn_c presented;
    // Uops that hold a slot and wait in the sequencer's dispatch buffer
    insn_c buffered[$];
    bit accept_now = 0;
    bit first_after_reset = 0;
    insn_c by_id[int];
    insn_c live[$];
    insn_c slot_owner[NUM_SLOTS];
    insn_c pp_queue[$];
    insn_c moved_queue[$];
    insn_c cpl_queue[NUM_WP][$];
    step_c channel[NUM_RQ][$];
    step_c showing[NUM_RQ];
    step_c read_pipe[NUM_RQ][$];
    step_c write_pipe[NUM_WP][$];

    // Data order model: last writer and youngest reader of every group
    int version[NUM_GROUPS];
    int max_reader[NUM_GROUPS];

    // Event log for the directed checks, keyed by id * NUM_GROUPS + group
    int fwd_read_at[int];
    int fwd_dst_at[int];
    int write_last_at[int];
    int release_at[int];
    int dispatch_at[int];
    int dispatch_count = 0;
    int dispatches_in_fault = 0;
    int stat_kills = 0;
    int stat_flushed = 0;
    int stat_faults = 0;
    int stat_trims = 0;
    int stat_blocked = 0;
    int stat_forwards = 0;
    int stat_full = 0;

    // Events chosen for this cycle
    step_c read_now[NUM_RQ];
    step_c write_now[NUM_WP];
    insn_c cpl_now[NUM_WP];
    insn_c pp_now;
    insn_c moved_now;
    insn_c retire_now;
    logic [NUM_SLOTS-1:0] flush_expect = '0;
    bit model_ptr_valid = 0;
    insn_c model_ptr;

    function automatic int key(int id, int group);
      return id * NUM_GROUPS + group;
    endfunction

    function automatic void fail(string message);
      failures++;
      if (failures == 1) begin
        $display("TEST FAILED: %s (cycle %0d)", message, cycle);
        $fatal(1, "test %s failed", test_name);
      end
    endfunction

    // ------------------------------------------------------------------
    // Instruction construction
    // ------------------------------------------------------------------
    function automatic logic [63:0] reg_groups(int vreg, int emul);
      logic [63:0] mask = '0;
      for (int g = 2 * vreg; g < 2 * (vreg + emul); g++) mask[g] = 1'b1;
      return mask;
    endfunction

    function automatic opnd_sel_t sel(int group, bit read, bit last);
      opnd_sel_t value = '0;
      value.valid = 1'b1;
      value.read  = read;
      value.group = GROUP_IDX_W'(group);
      value.last  = last;
      value.eew   = vsew_e'(rnd(4));
      return value;
    endfunction

    function automatic step_c new_step(insn_c insn, int rq_index, int order);
      step_c step = new();
      step.insn = insn;
      step.rq = rq_index;
      step.order = order;
      step.req = '0;
      step.req.ctx = CTX_W'(rnd(65536));
      step.wp = unit_wp(insn.unit);
      step.wr_group = -1;
      return step;
    endfunction

    function automatic void set_mask(step_c step, int base, bit last);
      step.req.mask_valid = 1'b1;
      step.req.mask_base  = ELEM_IDX_W'(base);
      step.req.mask_last  = last;
    endfunction

    function automatic void set_write(step_c step, int group, bit last, bit permission);
      step.write = 1'b1;
      step.wr_group = group;
      step.wr_last = last;
      if (permission) begin
        step.req.dst_valid = 1'b1;
        step.req.dst_group = GROUP_IDX_W'(group);
      end
    endfunction

    function automatic insn_c new_insn(string name, int unit);
      insn_c insn = new();
      insn.id = next_id++;
      insn.name = name;
      insn.unit = unit;
      insn.mem = (unit == int'(UNIT_LSU));
      insn.pp_kind = PP_CLEAR;
      insn.pp_delay = rnd_between(pp_delay_min, pp_delay_max);
      insn.fflags = 5'(rnd(32));
      insn.vxsat = 1'(rnd(2));
      insn.scalar = rnd64();
      insn.cause = chance(50) ? CAUSE_LD_PAGE : CAUSE_ST_ACCESS;
      insn.tval = rnd64();
      insn.elem = int'(rnd(512));
      by_id[insn.id] = insn;
      return insn;
    endfunction

    // Mask bits of elements [base, base + 32) lie in v0 group base / 256
    function automatic int mask_group_of(int base);
      return base >> $clog2(GROUP_W);
    endfunction

    // The last flags go on the final read of each group over every operand and
    // the mask, so a group that is both a source and v0 is released only once
    function automatic void mark_last_reads(insn_c insn, int rq_index);
      int last_step[NUM_GROUPS];
      foreach (last_step[group]) last_step[group] = -1;
      foreach (insn.steps[index]) begin
        step_c step = insn.steps[index];
        if (step.rq == rq_index) begin
          if (step.req.a.valid && step.req.a.read) last_step[step.req.a.group] = index;
          if (step.req.b.valid && step.req.b.read) last_step[step.req.b.group] = index;
          if (step.req.c.valid && step.req.c.read) last_step[step.req.c.group] = index;
          if (step.req.mask_valid) last_step[mask_group_of(int'(step.req.mask_base))] = index;
        end
      end
      foreach (insn.steps[index]) begin
        step_c step = insn.steps[index];
        if (step.rq == rq_index) begin
          step.req.a.last = step.req.a.valid && step.req.a.read && last_step[step.req.a.group] == index;
          step.req.b.last = step.req.b.valid && step.req.b.read && last_step[step.req.b.group] == index;
          step.req.c.last = step.req.c.valid && step.req.c.read && last_step[step.req.c.group] == index;
          step.req.mask_last = step.req.mask_valid &&
              last_step[mask_group_of(int'(step.req.mask_base))] == index;
        end
      end
    endfunction

    // kind 0 normal, 1 widening, 2 narrowing. steps < 0 runs the full length.
    function automatic insn_c make_compute(string name, int unit, int kind, int sew, int vd,
                                           int emul_d, int vs1, int vs2, int emul_s, bit acc,
                                           bit masked, int steps);
      insn_c insn = new_insn(name, unit);
      int full = 0;
      int per_group = 32 >> sew;
      // Units may carry any source on any operand, so vs1 sometimes rides on c
      bit on_c = !acc && chance(50);
      insn.wr_groups = reg_groups(vd, emul_d);
      insn.rd_groups = '0;
      if (vs1 >= 0) insn.rd_groups |= reg_groups(vs1, emul_s);
      if (vs2 >= 0) insn.rd_groups |= reg_groups(vs2, emul_s);
      if (acc) insn.rd_groups |= reg_groups(vd, emul_d);
      if (masked) insn.rd_groups |= reg_groups(0, 1);

      full = (kind == 2) ? 2 * emul_s : 2 * emul_d;
      if (steps < 0 || steps > full) steps = full;
      for (int k = 0; k < steps; k++) begin
        step_c step = new_step(insn, unit_rq(unit), k);
        int src = (kind == 1) ? k / 2 : k;
        bit src_read = (kind != 1) || (k % 2 == 0);
        bit src_last = (kind != 1) || (k % 2 == 0);
        int dst = (kind == 2) ? k / 2 : k;
        if (vs1 >= 0 && on_c) step.req.c = sel(2 * vs1 + src, src_read, src_read && src_last);
        else if (vs1 >= 0) step.req.a = sel(2 * vs1 + src, src_read, src_read && src_last);
        if (vs2 >= 0) step.req.b = sel(2 * vs2 + src, src_read, src_read && src_last);
        if (acc && kind != 2) step.req.c = sel(2 * vd + dst, 1'b1, 1'b1);
        else if (acc && kind == 2) step.req.a = sel(2 * vd + dst, 1'b1, 1'b1);
        if (masked) set_mask(step, k * per_group, 1'b0);
        set_write(step, 2 * vd + dst, (kind != 2) || (k % 2 == 1) || (k == steps - 1), 1'b1);
        insn.steps.push_back(step);
      end
      mark_last_reads(insn, unit_rq(unit));
      insn.orders = steps;
      return insn;
    endfunction

    // Memory access of nf fields of emul registers each, at data register vd.
    // Segment loads write every group in two passes interleaved over the fields.
    function automatic insn_c make_mem(string name, bit store, int vd, int emul, int nf, int vidx,
                                       bit masked, int eew);
      insn_c insn = new_insn(name, int'(UNIT_LSU));
      int groups = 2 * emul;
      int per_group = 32 >> eew;
      insn.store = store;
      insn.orders = groups;
      insn.limit = groups;
      insn.rd_groups = '0;
      insn.wr_groups = '0;
      for (int f = 0; f < nf; f++) begin
        if (store) insn.rd_groups |= reg_groups(vd + f * emul, emul);
        else insn.wr_groups |= reg_groups(vd + f * emul, emul);
      end
      if (vidx >= 0) insn.rd_groups |= reg_groups(vidx, emul);
      if (masked) insn.rd_groups |= reg_groups(0, 1);

      // Pre-pass reads of index and mask, never the last use
      if (vidx >= 0) begin
        for (int k = 0; k < groups; k++) begin
          step_c step = new_step(insn, RQ_LPX, -1);
          step.req.a = sel(2 * vidx + k, 1'b1, 1'b0);
          if (masked) set_mask(step, k * per_group, 1'b0);
          insn.steps.push_back(step);
        end
      end else if (masked) begin
        step_c step = new_step(insn, RQ_LPX, -1);
        set_mask(step, 0, 1'b0);
        insn.steps.push_back(step);
      end

      if (store) begin
        for (int k = 0; k < groups; k++) begin
          for (int f = 0; f < nf; f++) begin
            step_c step = new_step(insn, RQ_STD, k);
            step.req.a = sel(2 * (vd + f * emul) + k, 1'b1, 1'b1);
            if (f == 0 && vidx >= 0) step.req.b = sel(2 * vidx + k, 1'b1, 1'b1);
            if (f == 0 && masked) set_mask(step, k * per_group, 1'b0);
            insn.steps.push_back(step);
          end
        end
        mark_last_reads(insn, RQ_STD);
      end else begin
        if (vidx >= 0 || masked) begin
          for (int k = 0; k < groups; k++) begin
            step_c step = new_step(insn, RQ_LDX, k);
            if (vidx >= 0) step.req.a = sel(2 * vidx + k, 1'b1, 1'b1);
            if (masked) set_mask(step, k * per_group, 1'b0);
            insn.steps.push_back(step);
          end
          mark_last_reads(insn, RQ_LDX);
        end
        for (int k = 0; k < groups; k++) begin
          for (int pass = (nf > 1) ? 0 : 1; pass < 2; pass++) begin
            for (int f = 0; f < nf; f++) begin
              step_c step = new_step(insn, RQ_LDW, k);
              set_write(step, 2 * (vd + f * emul) + k, pass == 1, 1'b1);
              insn.steps.push_back(step);
            end
          end
        end
      end
      return insn;
    endfunction

    function automatic void plan_prepass(insn_c insn, pp_kind_e kind, int limit, int partial);
      insn.pp_kind = kind;
      insn.partial = partial;
      if (kind == PP_CLEAR) insn.limit = insn.orders;
      else insn.limit = (limit < partial) ? partial : limit;
    endfunction

    // ------------------------------------------------------------------
    // Random program with dense register reuse
    // ------------------------------------------------------------------
    function automatic int pick_emul(int most);
      int emul = 0;
      case (rnd(
          10
      ))
        0, 1, 2, 3: emul = 1;
        4, 5, 6: emul = 2;
        7, 8: emul = 4;
        default: emul = 8;
      endcase
      return (emul > most) ? most : emul;
    endfunction

    function automatic int pick_reg(int emul, int span);
      int top = (allow_high_regs && chance(10)) ? 32 : 16;
      int slots = (top - span) / emul + 1;
      return int'(rnd(slots)) * emul;
    endfunction

    function automatic insn_c random_insn();
      if (chance(p_mem)) begin
        bit store = chance(40);
        int emul = pick_emul(8);
        int nf = chance(70) ? 1 : rnd_between(1, 8 / emul);
        int vd = pick_reg(emul, emul * nf);
        int vidx = chance(20) ? pick_reg(emul, emul) : -1;
        insn_c insn = make_mem(
            store ? "store" : "load", store, vd, emul, nf, vidx, chance(25), int'(rnd(4))
        );
        int partial = chance(p_partial) ? rnd_between(1, insn.orders - 1) : 0;
        if (insn.orders < 2) partial = 0;
        if (chance(p_fault)) plan_prepass(insn, PP_FAULT, int'(rnd(insn.orders)), partial);
        else if (!store && insn.orders > 1 && chance(p_trim)) begin
          plan_prepass(insn, PP_TRIM, rnd_between(1, insn.orders - 1), partial);
        end else plan_prepass(insn, PP_CLEAR, 0, partial);
        return insn;
      end else begin
        int unit = int'(rnd(NumCompute));
        int kind = chance(70) ? 0 : (chance(50) ? 1 : 2);
        int emul_s = pick_emul(8);
        int emul_d = 0;
        int vd = 0;
        int vs1 = 0;
        int vs2 = 0;
        int steps = 0;
        int sew = 0;
        bit acc = 0;
        bit masked = 0;
        if (kind == 1 && emul_s == 8) emul_s = 4;
        if (kind == 2 && emul_s == 1) emul_s = 2;
        emul_d = (kind == 1) ? 2 * emul_s : ((kind == 2) ? emul_s / 2 : emul_s);
        vd = pick_reg(emul_d, emul_d);
        vs1 = chance(60) ? pick_reg(emul_s, emul_s) : -1;
        vs2 = pick_reg(emul_s, emul_s);
        steps = chance(20) ? int'(rnd(17)) : -1;
        sew = int'(rnd(4));
        acc = chance(25);
        masked = chance(30);
        return make_compute(
            "op", unit, kind, sew, vd, emul_d, vs1, vs2, emul_s, acc, masked, steps
        );
      end
    endfunction

    function automatic uop_t make_uop(insn_c insn);
      uop_t uop;
      uop = '0;
      uop.unit = unit_e'(insn.unit);
      uop.op = OP_W'(rnd(20));
      uop.sew = vsew_e'(rnd(4));
      uop.lmul = vlmul_e'(rnd(4));
      uop.vl = VL_W'(rnd(512));
      uop.vm = 1'(rnd(2));
      uop.vd = VREG_W'(rnd(32));
      uop.vs1 = VREG_W'(rnd(32));
      uop.vs2 = VREG_W'(rnd(32));
      uop.scalar = rnd64();
      uop.rs2 = rnd64();
      uop.rd_groups = insn.rd_groups;
      uop.wr_groups = insn.wr_groups;
      return uop;
    endfunction

    // ------------------------------------------------------------------
    // Model queries
    // ------------------------------------------------------------------
    function automatic bit older_unwritten(insn_c me, int group);
      foreach (live[index]) begin
        insn_c other = live[index];
        if (other.id >= me.id) break;
        if (other.wr_groups[group] && !other.complete && !other.written[group]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit older_reading(insn_c me, int group);
      foreach (live[index]) begin
        insn_c other = live[index];
        if (other.id >= me.id) break;
        if (other.rd_groups[group] && !other.complete && !other.released[group]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit model_blocked(step_c step);
      op_req_t request = step.req;
      insn_c   me = step.insn;
      if (request.a.valid && request.a.read && older_unwritten(me, int'(request.a.group))) return 1;
      if (request.b.valid && request.b.read && older_unwritten(me, int'(request.b.group))) return 1;
      if (request.c.valid && request.c.read && older_unwritten(me, int'(request.c.group))) return 1;
      if (request.mask_valid && older_unwritten(me, mask_group_of(int'(request.mask_base))))
        return 1;
      if (request.dst_valid && (older_unwritten(
              me, int'(request.dst_group)
          ) || older_reading(
              me, int'(request.dst_group)
          ))) begin
        return 1;
      end
      return 0;
    endfunction

    function automatic void find_pointer();
      model_ptr_valid = 1'b0;
      model_ptr = null;
      foreach (live[index]) begin
        if (live[index].mem && (!live[index].pp_done ||
                                (live[index].fault && !live[index].survived))) begin
          model_ptr_valid = 1'b1;
          model_ptr = live[index];
          break;
        end
      end
    endfunction

    function automatic bit pointer_committed();
      return model_ptr_valid && (model_ptr.moved || model_ptr.fault);
    endfunction

    function automatic logic [NUM_SLOTS-1:0] model_flush_set();
      logic [NUM_SLOTS-1:0] slots = '0;
      if (!model_ptr_valid) return slots;
      foreach (live[index]) begin
        if (live[index].id > model_ptr.id) slots[live[index].slot] = 1'b1;
      end
      if (!pointer_committed()) slots[model_ptr.slot] = 1'b1;
      return slots;
    endfunction

    function automatic bit model_any_fault();
      foreach (live[index]) if (live[index].fault && !live[index].survived) return 1'b1;
      return 1'b0;
    endfunction

    // Data groups a memory instruction may move now
    function automatic int allowed_orders(insn_c insn);
      if (insn.flushed) return 0;
      foreach (live[index]) begin
        insn_c other = live[index];
        if (other.id >= insn.id) break;
        if (other.mem && (!other.pp_done || (other.fault && !other.survived))) return 0;
      end
      if (insn.pp_done) return insn.limit;
      return insn.partial;
    endfunction

    function automatic int unit_load(int unit);
      int count = 0;
      foreach (live[index]) begin
        insn_c insn = live[index];
        if (insn.unit == unit && insn.steps_left > 0) count++;
      end
      return count;
    endfunction

    // ------------------------------------------------------------------
    // Driving
    // ------------------------------------------------------------------
    function automatic void clear_inputs();
      disp_valid = 1'b0;
      disp_uop = '0;
      retire_valid = 1'b0;
      retire_slot = '0;
      kill = 1'b0;
      kill_in = 1'b0;
      kill_pending = 1'b0;
      unit_disp_ready = '0;
      rq_valid = '0;
      vrf_rq_ready = '0;
      cpl_valid = '0;
      prepass_valid = 1'b0;
      prepass = '0;
      moved_valid = 1'b0;
      moved_slot = '0;
      for (int index = 0; index < NUM_RQ; index++) begin
        rq[index] = '0;
        rd_done[index] = '0;
      end
      for (int index = 0; index < NUM_WP; index++) begin
        wr_done[index] = '0;
        cpl[index] = '0;
      end
    endfunction

    // The sequencer registers kill_i, so the flush of a kill raised in one
    // cycle is computed in the next from the state the kill cycle left
    function automatic void plan_kill();
      kill = kill_pending;
      kill_pending = 1'b0;
      kill_in = 1'b0;
      find_pointer();
      flush_expect = kill ? model_flush_set() : '0;
      if (kill && kill_at == cycle) kill_at = cycle + 1;
      if (!kill && (kill_at == cycle || (kill_at < 0 && p_kill_permille > 0 &&
                                         cycle - last_kill > 8 && rnd(
              1000
          ) < p_kill_permille && !trap_pending))) begin
        kill_in = 1'b1;
        kill_pending = 1'b1;
        kill_at = -1;
        last_kill = cycle;
      end
    endfunction

    function automatic void drive_issue();
      if (presented == null && cycle >= resume_at && chance(p_issue)) begin
        if (backlog.size() == 0 && random_program && generated < num_insns) begin
          backlog.push_back(random_insn());
          generated++;
        end
        if (backlog.size() > 0) begin
          presented = backlog.pop_front();
          presented.uop = make_uop(presented);
        end
      end
      disp_valid = (presented != null);
      disp_uop   = (presented != null) ? presented.uop : '0;
    endfunction

    function automatic void drive_retire();
      retire_now   = null;
      retire_valid = 1'b0;
      retire_slot  = '0;
      if (trap_pending) return;
      foreach (live[index]) begin
        insn_c insn = live[index];
        if (!insn.retired) begin
          bit ready = insn.mem ? insn.pp_done : insn.complete;
          if (ready && chance(p_retire)) begin
            retire_now   = insn;
            retire_valid = 1'b1;
            retire_slot  = SLOT_W'(insn.slot);
          end
          break;
        end
      end
    endfunction

    function automatic void drive_ready();
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        unit_disp_ready[unit] = chance(p_unit_ready) && unit_load(unit) < unit_cap;
      end
      for (int index = 0; index < NUM_RQ; index++) begin
        vrf_rq_ready[index] = chance(p_vrf_ready);
      end
    endfunction

    function automatic bit step_allowed(step_c step);
      if (step.insn.flushed) return 1'b0;
      if (step.rq == RQ_LPX || !step.insn.mem) return 1'b1;
      return step.order < allowed_orders(step.insn);
    endfunction

    function automatic void drive_requests();
      for (int index = 0; index < NUM_RQ; index++) begin
        if (showing[index] == null && channel[index].size() > 0) begin
          if (step_allowed(channel[index][0]) && chance(p_present)) begin
            showing[index] = channel[index].pop_front();
            showing[index].present_at = cycle;
          end
        end
        rq_valid[index] = (showing[index] != null);
        if (showing[index] != null) begin
          rq[index] = showing[index].req;
          rq[index].slot = SLOT_W'(showing[index].insn.slot);
        end else begin
          rq[index] = '0;
        end
      end
    endfunction

    function automatic void drive_reports();
      // Reads performed by the register file
      for (int index = 0; index < NUM_RQ; index++) begin
        read_now[index] = null;
        rd_done[index]  = '0;
        if (read_pipe[index].size() > 0 && read_pipe[index][0].ready_at <= cycle) begin
          step_c step = read_pipe[index][0];
          logic [63:0] release_groups = '0;
          read_now[index] = step;
          if (step.req.a.valid && step.req.a.read && step.req.a.last)
            release_groups[step.req.a.group] = 1;
          if (step.req.b.valid && step.req.b.read && step.req.b.last)
            release_groups[step.req.b.group] = 1;
          if (step.req.c.valid && step.req.c.read && step.req.c.last)
            release_groups[step.req.c.group] = 1;
          if (step.req.mask_valid && step.req.mask_last) begin
            release_groups[mask_group_of(int'(step.req.mask_base))] = 1'b1;
          end
          if (release_groups != '0) begin
            rd_done[index].valid = 1'b1;
            rd_done[index].slot = SLOT_W'(step.insn.slot);
            rd_done[index].release_groups = release_groups;
          end
        end
      end

      // Writes performed; an uncommitted load never writes in a kill cycle
      for (int index = 0; index < NUM_WP; index++) begin
        write_now[index] = null;
        wr_done[index]   = '0;
        if (write_pipe[index].size() > 0 && write_pipe[index][0].ready_at <= cycle) begin
          step_c step = write_pipe[index][0];
          if (!(kill && flush_expect[step.insn.slot])) begin
            write_now[index] = step;
            wr_done[index].valid = 1'b1;
            wr_done[index].slot = SLOT_W'(step.insn.slot);
            wr_done[index].group = GROUP_IDX_W'(step.wr_group);
            wr_done[index].last = step.wr_last;
          end
        end
      end

      // Completions
      cpl_valid = '0;
      for (int index = 0; index < NUM_WP; index++) begin
        cpl_now[index] = null;
        cpl[index] = '0;
        if (cpl_queue[index].size() > 0 && cpl_queue[index][0].cpl_at <= cycle) begin
          insn_c insn = cpl_queue[index][0];
          cpl_now[index] = insn;
          cpl_valid[index] = 1'b1;
          cpl[index].slot = SLOT_W'(insn.slot);
          cpl[index].fflags = insn.fflags;
          cpl[index].vxsat = insn.vxsat;
          cpl[index].scalar = insn.scalar;
        end
      end

      // Pre-pass results in order
      pp_now = null;
      prepass_valid = 1'b0;
      prepass = '0;
      if (pp_queue.size() > 0 && pp_queue[0].pp_ready_at >= 0 && pp_queue[0].pp_ready_at <= cycle) begin
        insn_c insn = pp_queue[0];
        pp_now = insn;
        prepass_valid = 1'b1;
        prepass.slot = SLOT_W'(insn.slot);
        prepass.kind = insn.pp_kind;
        if (insn.pp_kind == PP_FAULT) begin
          prepass.cause = insn.cause;
          prepass.tval  = insn.tval;
        end else begin
          prepass.cause = CAUSE_ILLEGAL_INSN;
        end
        prepass.elem = ELEM_IDX_W'(insn.elem);
      end

      // First move: a load's first group write, a store's first burst
      moved_now   = null;
      moved_valid = 1'b0;
      moved_slot  = '0;
      if (write_now[WP_LSD] != null && !write_now[WP_LSD].insn.moved_sent) begin
        moved_now = write_now[WP_LSD].insn;
      end else if (moved_queue.size() > 0 && moved_queue[0].moved_at <= cycle) begin
        if (!(kill && flush_expect[moved_queue[0].slot])) moved_now = moved_queue[0];
      end
      if (moved_now != null) begin
        moved_valid = 1'b1;
        moved_slot  = SLOT_W'(moved_now.slot);
      end
    endfunction

    // ------------------------------------------------------------------
    // Checks of the DUT outputs against the model
    // ------------------------------------------------------------------
    function automatic void check_outputs();
      logic [NUM_UNITS-1:0] expect_offer = '0;
      bit expect_ready;
      int live_count = live.size();

      // Commit pointer and flush
      if (commit_ptr.valid !== model_ptr_valid) fail("commit pointer valid differs from the model");
      if (model_ptr_valid && (int'(commit_ptr.slot) != model_ptr.slot ||
                              commit_ptr.committed !== pointer_committed())) begin
        fail($sformatf(
             "commit pointer slot %0d committed %0d, model slot %0d committed %0d",
             commit_ptr.slot,
             commit_ptr.committed,
             model_ptr.slot,
             pointer_committed()
             ));
      end
      if (flush.valid !== kill) fail("flush valid does not follow kill");
      if (flush.slots !== (kill ? flush_expect : '0)) begin
        fail($sformatf("flush slots %b, model %b", flush.slots, flush_expect));
      end

      // Dispatch. The sequencer takes a uop while it has a free slot, room in
      // its two-entry buffer, no flush and no open fault, and a compute uop
      // only behind a clear pointer. The buffer head is offered to its unit,
      // except in the flush cycle and, for a memory uop, while a fault is open.
      if (live_count == NUM_SLOTS) stat_full++;
      expect_ready = live_count < NUM_SLOTS && buffered.size() < 2 && !kill && !model_any_fault() &&
          !first_after_reset;
      if (disp_ready !== expect_ready) begin
        fail($sformatf("dispatch ready %0d, model %0d", disp_ready, expect_ready));
      end
      accept_now = presented != null && expect_ready && (presented.mem || !model_ptr_valid);
      if (accept_now && slot_owner[disp_slot] != null) begin
        fail($sformatf("slot %0d taken while in use", disp_slot));
      end
      if (buffered.size() > 0 && !kill && !(buffered[0].mem && model_any_fault())) begin
        expect_offer[buffered[0].unit] = 1'b1;
      end
      if (unit_disp_valid !== expect_offer) begin
        fail($sformatf("unit dispatch valid %b, model %b", unit_disp_valid, expect_offer));
      end
      if (expect_offer != '0) begin
        if (unit_disp.uop !== buffered[0].uop) fail("unit dispatch payload differs from the uop");
        if (int'(unit_disp.slot) != buffered[0].slot) fail("unit dispatch slot differs");
      end

      // Operand requests
      for (int index = 0; index < NUM_RQ; index++) begin
        if (showing[index] != null) begin
          step_c step = showing[index];
          bit expect_forward = !model_blocked(step) && !(kill && flush_expect[step.insn.slot]);
          if (!expect_forward) stat_blocked++;
          if (vrf_rq_valid[index] !== expect_forward) begin
            fail($sformatf(
                 "requester %0d slot %0d (%s %0d): forward %0d, model %0d",
                 index,
                 step.insn.slot,
                 step.insn.name,
                 step.insn.id,
                 vrf_rq_valid[index],
                 expect_forward
                 ));
          end
          if (rq_ready[index] !== (expect_forward && vrf_rq_ready[index])) begin
            fail($sformatf("requester %0d ready differs", index));
          end
          if (vrf_rq_valid[index] && vrf_rq[index] !== rq[index]) begin
            fail($sformatf("requester %0d request changed on its way", index));
          end
        end else if (vrf_rq_valid[index] !== 1'b0 || rq_ready[index] !== 1'b0) begin
          fail($sformatf("requester %0d forwarded without a request", index));
        end
      end

      // Slot table
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        insn_c insn = slot_owner[slot];
        if (slot_info[slot].valid !== (insn != null)) begin
          fail($sformatf("slot %0d valid %0d, model %0d", slot, slot_info[slot].valid, insn != null
               ));
        end else if (insn != null) begin
          if (slot_info[slot].complete !== insn.complete)
            fail($sformatf("slot %0d complete", slot));
          if (slot_info[slot].prepass_done !== insn.pp_done)
            fail($sformatf("slot %0d prepass", slot));
          if (slot_info[slot].fault !== insn.fault) fail($sformatf("slot %0d fault", slot));
          if (slot_info[slot].trim !== insn.trim) fail($sformatf("slot %0d trim", slot));
          if (insn.fault && (slot_info[slot].cause !== insn.cause ||
                             slot_info[slot].tval !== insn.tval)) begin
            fail($sformatf("slot %0d trap cause or tval", slot));
          end
          if (insn.pp_done && int'(slot_info[slot].elem) != insn.elem) begin
            fail($sformatf("slot %0d element", slot));
          end
          if (insn.complete && (slot_info[slot].fflags !== insn.fflags ||
                                slot_info[slot].vxsat !== insn.vxsat ||
                                slot_info[slot].scalar !== insn.scalar)) begin
            fail($sformatf("slot %0d completion values", slot));
          end
          for (int other = 0; other < NUM_SLOTS; other++) begin
            if (slot_owner[other] != null && slot_older[slot][other] !==
                (slot_owner[other].id < insn.id)) begin
              fail($sformatf("age of slots %0d and %0d", slot, other));
            end
          end
        end
      end

      begin
        bit any_mem = 1'b0;
        foreach (live[index]) if (live[index].mem) any_mem = 1'b1;
        if (mem_idle !== !any_mem) fail("mem_idle differs from the model");
      end
    endfunction

    // ------------------------------------------------------------------
    // Model update at the clock edge
    // ------------------------------------------------------------------
    function automatic void read_group(insn_c insn, int group);
      if (version[group] > insn.id) begin
        fail($sformatf(
             "%s %0d read group %0d after younger %0d wrote it",
             insn.name,
             insn.id,
             group,
             version[group]
             ));
      end else if (version[group] >= 0 && version[group] != insn.id) begin
        insn_c writer = by_id[version[group]];
        if (!writer.written[group] && !writer.complete) begin
          fail($sformatf(
               "%s %0d read group %0d while %0d was still writing it",
               insn.name,
               insn.id,
               group,
               writer.id
               ));
        end
      end
      if (insn.id > max_reader[group]) max_reader[group] = insn.id;
    endfunction

    function automatic void write_group(insn_c insn, int group);
      if (version[group] > insn.id) begin
        fail($sformatf(
             "%s %0d wrote group %0d after younger %0d", insn.name, insn.id, group, version[group]
             ));
      end
      if (max_reader[group] > insn.id) begin
        fail($sformatf(
             "%s %0d wrote group %0d after younger %0d read it",
             insn.name,
             insn.id,
             group,
             max_reader[group]
             ));
      end
      version[group] = insn.id;
    endfunction

    function automatic void step_finished(step_c step);
      insn_c insn = step.insn;
      step.done = 1'b1;
      insn.steps_left--;
      try_complete(insn);
    endfunction

    function automatic void try_complete(insn_c insn);
      int delay = 0;
      if (insn.cpl_queued || insn.flushed || insn.steps_left > 0) return;
      if (insn.mem && !insn.pp_done) return;
      if (insn.behind != null && !insn.behind.complete) return;
      // A store reports its first burst before it can complete
      if (insn.moved_queued && !insn.moved_sent) return;
      delay = (insn.mem && insn.store) ? rnd_between(1, store_resp_max) : int'(rnd(3));
      insn.cpl_at = cycle + 1 + delay;
      insn.cpl_queued = 1'b1;
      cpl_queue[unit_wp(insn.unit)].push_back(insn);
    endfunction

    // Steps beyond a fault or trim never run
    function automatic void drop_beyond_limit(insn_c insn);
      for (int index = 0; index < NUM_RQ; index++) begin
        for (int position = channel[index].size() - 1; position >= 0; position--) begin
          step_c step = channel[index][position];
          if (step.insn == insn && step.order >= insn.limit) begin
            channel[index].delete(position);
            insn.steps_left--;
          end
        end
      end
    endfunction

    function automatic void flush_insn(insn_c insn);
      insn.flushed = 1'b1;
      slot_owner[insn.slot] = null;
      for (int position = buffered.size() - 1; position >= 0; position--) begin
        if (buffered[position] == insn) buffered.delete(position);
      end
      for (int index = 0; index < NUM_RQ; index++) begin
        for (int position = channel[index].size() - 1; position >= 0; position--) begin
          if (channel[index][position].insn == insn) channel[index].delete(position);
        end
        for (int position = read_pipe[index].size() - 1; position >= 0; position--) begin
          if (read_pipe[index][position].insn == insn) read_pipe[index].delete(position);
        end
        if (showing[index] != null && showing[index].insn == insn) showing[index] = null;
      end
      for (int index = 0; index < NUM_WP; index++) begin
        for (int position = write_pipe[index].size() - 1; position >= 0; position--) begin
          if (write_pipe[index][position].insn == insn) write_pipe[index].delete(position);
        end
        for (int position = cpl_queue[index].size() - 1; position >= 0; position--) begin
          if (cpl_queue[index][position] == insn) cpl_queue[index].delete(position);
        end
      end
      for (int position = pp_queue.size() - 1; position >= 0; position--) begin
        if (pp_queue[position] == insn) pp_queue.delete(position);
      end
      for (int position = moved_queue.size() - 1; position >= 0; position--) begin
        if (moved_queue[position] == insn) moved_queue.delete(position);
      end
    endfunction

    // The sequencer takes the uop into a slot, and its unit takes it from the
    // dispatch buffer later
    function automatic void dispatch(insn_c insn, int slot);
      insn.slot = slot;
      insn.dispatched = 1'b1;
      slot_owner[slot] = insn;
      live.push_back(insn);
      buffered.push_back(insn);
      dispatch_at[insn.id] = cycle;
      dispatch_count++;
      insn.steps_left = insn.steps.size();
    endfunction

    function automatic void unit_takes(insn_c insn);
      foreach (insn.steps[index]) channel[insn.steps[index].rq].push_back(insn.steps[index]);
      if (insn.mem) begin
        pp_queue.push_back(insn);
        insn.pp_ready_at = -1;
      end
      try_complete(insn);
    endfunction

    function automatic void update_prepass_timer();
      // The head pre-pass reports once its own index and mask reads are done
      if (pp_queue.size() > 0 && pp_queue[0].pp_ready_at < 0) begin
        insn_c insn = pp_queue[0];
        bit reads_done = 1'b1;
        foreach (insn.steps[index]) begin
          if (insn.steps[index].rq == RQ_LPX && !insn.steps[index].done) reads_done = 1'b0;
        end
        if (reads_done) insn.pp_ready_at = cycle + insn.pp_delay;
      end
    endfunction

    function automatic void commit_cycle();
      bit progress = 1'b0;
      bit fault_before = model_any_fault();

      // Reads performed
      for (int index = 0; index < NUM_RQ; index++) begin
        step_c step = read_now[index];
        if (step != null) begin
          void'(read_pipe[index].pop_front());
          if (step.req.a.valid && step.req.a.read) read_group(step.insn, int'(step.req.a.group));
          if (step.req.b.valid && step.req.b.read) read_group(step.insn, int'(step.req.b.group));
          if (step.req.c.valid && step.req.c.read) read_group(step.insn, int'(step.req.c.group));
          if (step.req.mask_valid) read_group(step.insn, mask_group_of(int'(step.req.mask_base)));
          if (rd_done[index].valid) begin
            step.insn.released |= rd_done[index].release_groups;
            for (int group = 0; group < NUM_GROUPS; group++) begin
              if (rd_done[index].release_groups[group] && !release_at.exists(
                      key(step.insn.id, group)
                  )) begin
                release_at[key(step.insn.id, group)] = cycle;
              end
            end
          end
          if (step.rq == RQ_STD && !step.insn.moved_queued) begin
            step.insn.moved_queued = 1'b1;
            step.insn.moved_at = cycle + 1;
            moved_queue.push_back(step.insn);
          end
          if (step.write) begin
            int ready = cycle + rnd_between(lat_min[step.wp], lat_max[step.wp]);
            int tail = write_pipe[step.wp].size();
            if (tail > 0 && write_pipe[step.wp][tail-1].ready_at + write_gap[step.wp] > ready) begin
              ready = write_pipe[step.wp][tail-1].ready_at + write_gap[step.wp];
            end
            step.ready_at = ready;
            write_pipe[step.wp].push_back(step);
          end else begin
            step_finished(step);
          end
        end
      end

      // Writes performed
      for (int index = 0; index < NUM_WP; index++) begin
        step_c step = write_now[index];
        if (step != null) begin
          void'(write_pipe[index].pop_front());
          write_group(step.insn, step.wr_group);
          if (step.wr_last) begin
            step.insn.written[step.wr_group] = 1'b1;
            write_last_at[key(step.insn.id, step.wr_group)] = cycle;
          end
          step_finished(step);
        end
      end

      // Moves
      if (moved_now != null) begin
        moved_now.moved = 1'b1;
        moved_now.moved_sent = 1'b1;
        if (moved_queue.size() > 0 && moved_queue[0] == moved_now) void'(moved_queue.pop_front());
        try_complete(moved_now);
      end

      // Completions
      for (int index = 0; index < NUM_WP; index++) begin
        if (cpl_now[index] != null) begin
          void'(cpl_queue[index].pop_front());
          cpl_now[index].complete = 1'b1;
          progress = 1'b1;
          foreach (live[position]) begin
            if (live[position].behind == cpl_now[index]) try_complete(live[position]);
          end
        end
      end

      // Pre-pass results
      if (pp_now != null) begin
        insn_c insn = pp_now;
        void'(pp_queue.pop_front());
        insn.pp_done = 1'b1;
        insn.fault   = (insn.pp_kind == PP_FAULT);
        if (insn.fault) stat_faults++;
        if (insn.pp_kind == PP_TRIM) stat_trims++;
        insn.trim = (insn.pp_kind == PP_TRIM);
        if (insn.pp_kind != PP_CLEAR) drop_beyond_limit(insn);
        try_complete(insn);
      end

      // Retire
      if (retire_now != null) begin
        retire_now.retired = 1'b1;
        progress = 1'b1;
        // A fault found before an earlier kill responds without a second kill
        if (retire_now.fault && !retire_now.survived) begin
          trap_pending = 1'b1;
          kill_at = cycle + rnd_between(1, 6);
        end
      end

      // Forwarded requests enter the register file
      for (int index = 0; index < NUM_RQ; index++) begin
        if (showing[index] != null && vrf_rq_valid[index] && vrf_rq_ready[index]) begin
          step_c step = showing[index];
          int ready = cycle + 1 + int'(rnd(read_delay_max + 1));
          int tail = read_pipe[index].size();
          op_req_t request = step.req;
          if (tail > 0 && read_pipe[index][tail-1].ready_at > ready)
            ready = read_pipe[index][tail-1].ready_at;
          step.ready_at  = ready;
          step.forwarded = 1'b1;
          read_pipe[index].push_back(step);
          step.forward_at = cycle;
          stat_forwards++;
          showing[index] = null;
          if (request.a.valid && request.a.read && !fwd_read_at.exists(
                  key(step.insn.id, int'(request.a.group))
              )) begin
            fwd_read_at[key(step.insn.id, int'(request.a.group))] = cycle;
          end
          if (request.b.valid && request.b.read && !fwd_read_at.exists(
                  key(step.insn.id, int'(request.b.group))
              )) begin
            fwd_read_at[key(step.insn.id, int'(request.b.group))] = cycle;
          end
          if (request.c.valid && request.c.read && !fwd_read_at.exists(
                  key(step.insn.id, int'(request.c.group))
              )) begin
            fwd_read_at[key(step.insn.id, int'(request.c.group))] = cycle;
          end
          if (request.mask_valid) begin
            int group = mask_group_of(int'(request.mask_base));
            if (!fwd_read_at.exists(key(step.insn.id, group)))
              fwd_read_at[key(step.insn.id, group)] = cycle;
          end
          if (request.dst_valid && !fwd_dst_at.exists(
                  key(step.insn.id, int'(request.dst_group))
              )) begin
            fwd_dst_at[key(step.insn.id, int'(request.dst_group))] = cycle;
          end
        end
      end

      // Slots free once retired and complete, a faulted one only after a kill
      for (int index = live.size() - 1; index >= 0; index--) begin
        insn_c insn = live[index];
        if (insn.retired && insn.complete && (!insn.fault || insn.survived) && !flush_expect[insn.slot]) begin
          insn.freed = 1'b1;
          slot_owner[insn.slot] = null;
          live.delete(index);
          progress = 1'b1;
        end
      end

      // Kill
      if (kill) begin
        stat_kills++;
        for (int index = live.size() - 1; index >= 0; index--) begin
          if (flush_expect[live[index].slot]) begin
            stat_flushed++;
            flush_insn(live[index]);
            live.delete(index);
          end else begin
            live[index].survived = 1'b1;
          end
        end
        // Decoded uops younger than an open pointer go with the kill
        if (model_ptr_valid) begin
          presented = null;
          backlog.delete();
        end
        trap_pending = 1'b0;
        resume_at = cycle + rnd_between(2, 6);
        progress = 1'b1;
      end

      // Dispatch into a slot, and from the buffer to a unit
      if ((unit_disp_valid & unit_disp_ready) != '0) begin
        unit_takes(buffered.pop_front());
        progress = 1'b1;
      end
      if (accept_now) begin
        if (fault_before) dispatches_in_fault++;
        dispatch(presented, int'(disp_slot));
        presented = null;
        progress  = 1'b1;
      end

      update_prepass_timer();
      first_after_reset = 1'b0;
      if (progress) last_progress = cycle;
    endfunction

    function automatic bit drained();
      return presented == null && backlog.size() == 0 && live.size() == 0 && buffered.size() == 0 &&
          (!random_program || generated >= num_insns);
    endfunction


    function automatic void reset_model();
      backlog.delete();
      presented = null;
      buffered.delete();
      accept_now = 1'b0;
      first_after_reset = 1'b1;
      live.delete();
      pp_queue.delete();
      moved_queue.delete();
      for (int index = 0; index < NUM_SLOTS; index++) slot_owner[index] = null;
      for (int index = 0; index < NUM_RQ; index++) begin
        channel[index].delete();
        read_pipe[index].delete();
        showing[index] = null;
      end
      for (int index = 0; index < NUM_WP; index++) begin
        write_pipe[index].delete();
        cpl_queue[index].delete();
      end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        version[group] = -1;
        max_reader[group] = -1;
      end
      trap_pending = 1'b0;
      kill_at = -1;
      kill_pending = 1'b0;
      generated = 0;
    endfunction


    // ------------------------------------------------------------------
    // Directed helpers
    // ------------------------------------------------------------------
    function automatic int read_at(int id, int group);
      return logged(0, id, group);
    endfunction

    function automatic int dst_at(int id, int group);
      return logged(1, id, group);
    endfunction

    function automatic int written_at(int id, int group);
      return logged(2, id, group);
    endfunction

    function automatic int released_at(int id, int group);
      return logged(3, id, group);
    endfunction

    function automatic void expect_after(string what, int later, int earlier);
      if (later <= earlier) fail($sformatf("%s: cycle %0d is not after %0d", what, later, earlier));
    endfunction

    function automatic int logged(int table_id, int id, int group);
      int index = key(id, group);
      case (table_id)
        0: if (fwd_read_at.exists(index)) return fwd_read_at[index];
        1: if (fwd_dst_at.exists(index)) return fwd_dst_at[index];
        2: if (write_last_at.exists(index)) return write_last_at[index];
        default: if (release_at.exists(index)) return release_at[index];
      endcase
      fail($sformatf("no logged event %0d for instruction %0d group %0d", table_id, id, group));
      return -1;
    endfunction

    // Every read of a group by the consumer follows the producer's last write of it
    function automatic void expect_reads_after_writes(insn_c consumer, insn_c producer,
                                                      logic [63:0] groups);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        bit read = fwd_read_at.exists(key(consumer.id, group));
        bit written = write_last_at.exists(key(producer.id, group));
        string what = $sformatf("%s read of group %0d", consumer.name, group);
        if (groups[group] && read && written) begin
          expect_after(what, read_at(consumer.id, group), written_at(producer.id, group));
        end
      end
    endfunction

    // Directed timing: every unit quick and always ready
    function automatic void quiet_knobs();
      p_issue = 100;
      p_unit_ready = 100;
      p_vrf_ready = 100;
      p_present = 100;
      p_retire = 100;
      read_delay_max = 0;
    endfunction

    // Forward delay of a step that was waiting when its last hazard cleared
    function automatic int measure(step_c step, int clear, string what, inout int worst);
      int latency = step.forward_at - clear;
      if (latency < 1) fail($sformatf("%s forwarded %0d cycles after its hazard", what, latency));
      if (step.present_at > clear) return 0;
      if (latency > worst) worst = latency;
      if (latency != 1)
        fail($sformatf("%s forwarded %0d cycles after its last hazard", what, latency));
      return 1;
    endfunction



    function automatic void print_stats();
      $display(
          "stats: %0d cycles, %0d dispatched, %0d forwards, %0d blocked request cycles, %0d full-table cycles, %0d faults, %0d trims, %0d kills, %0d flushed",
          cycle, dispatch_count, stat_forwards, stat_blocked, stat_full, stat_faults, stat_trims,
          stat_kills, stat_flushed);
    endfunction

    // State of every live instruction, printed when the run hangs
    function automatic void dump_state();
      find_pointer();
      $display("  waiting at cycle %0d, %0d live, last progress at %0d", cycle, live.size(),
               last_progress);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_info[slot].valid) begin
          $display("  dut slot %0d: complete %0d prepass %0d fault %0d trim %0d owner %0d", slot,
                   slot_info[slot].complete, slot_info[slot].prepass_done, slot_info[slot].fault,
                   slot_info[slot].trim, (slot_owner[slot] != null) ? slot_owner[slot].id : -1);
        end
      end
      $display("  dut pointer valid %0d slot %0d committed %0d, unit offer %b ready %b",
               commit_ptr.valid, commit_ptr.slot, commit_ptr.committed, unit_disp_valid,
               unit_disp_ready);
      for (int index = 0; index < NUM_WP; index++) begin
        if (write_pipe[index].size() > 0 || cpl_queue[index].size() > 0) begin
          $display("  write port %0d: %0d writes, %0d completions queued", index,
                   write_pipe[index].size(), cpl_queue[index].size());
        end
      end
      if (pp_queue.size() > 0) begin
        $display("  pre-pass head %0d ready at %0d", pp_queue[0].id, pp_queue[0].pp_ready_at);
      end
      foreach (live[index]) begin
        insn_c insn = live[index];
        $display(
            "  %0d %s slot %0d unit %0d mem %0d retired %0d complete %0d pp %0d fault %0d moved %0d steps_left %0d allowed %0d",
            insn.id, insn.name, insn.slot, insn.unit, insn.mem, insn.retired, insn.complete,
            insn.pp_done, insn.fault, insn.moved, insn.steps_left, allowed_orders(insn));
      end
      for (int index = 0; index < NUM_RQ; index++) begin
        if (showing[index] != null) begin
          $display("  requester %0d shows %0d order %0d blocked %0d", index,
                   showing[index].insn.id, showing[index].order, model_blocked(showing[index]));
        end else if (channel[index].size() > 0) begin
          $display("  requester %0d head %0d order %0d allowed %0d", index,
                   channel[index][0].insn.id, channel[index][0].order, step_allowed(
                   channel[index][0]));
        end
      end
      if (presented != null)
        $display("  presented %0d %s unit %0d", presented.id, presented.name, presented.unit);
      foreach (buffered[index]) begin
        $display("  buffered %0d %s unit %0d slot %0d", buffered[index].id, buffered[index].name,
                 buffered[index].unit, buffered[index].slot);
      end
      $display("  pointer %0d trap_pending %0d kill_at %0d", model_ptr_valid ? model_ptr.id : -1,
               trap_pending, kill_at);
    endfunction

    function automatic void begin_cycle();
      cycle++;
      plan_kill();
      drive_issue();
      drive_retire();
      drive_ready();
      drive_requests();
      drive_reports();
      if (kill_on_move != null && moved_now == kill_on_move && !kill && !kill_pending) begin
        kill_in = 1'b1;
        kill_pending = 1'b1;
        last_kill = cycle;
        kill_on_move = null;
      end
    endfunction

    function automatic void end_cycle();
      check_outputs();
      commit_cycle();
      if (cycle > CycleLimit) begin
        dump_state();
        fail("watchdog: cycle limit reached");
      end
      if (cycle - last_progress > StallLimit) begin
        dump_state();
        fail("watchdog: no progress");
      end
    endfunction

  endclass

  // ------------------------------------------------------------------
  // Run loop
  // ------------------------------------------------------------------
  seq_model m;

  function automatic void drive_inputs();
    disp_valid = m.disp_valid;
    disp_uop = m.disp_uop;
    retire_valid = m.retire_valid;
    retire_slot = m.retire_slot;
    kill = m.kill_in;
    unit_disp_ready = m.unit_disp_ready;
    rq_valid = m.rq_valid;
    rq = m.rq;
    vrf_rq_ready = m.vrf_rq_ready;
    wr_done = m.wr_done;
    rd_done = m.rd_done;
    cpl_valid = m.cpl_valid;
    cpl = m.cpl;
    prepass_valid = m.prepass_valid;
    prepass = m.prepass;
    moved_valid = m.moved_valid;
    moved_slot = m.moved_slot;
  endfunction

  function automatic void sample_outputs();
    m.disp_ready = disp_ready;
    m.disp_slot = disp_slot;
    m.slot_info = slot_info;
    m.commit_ptr = commit_ptr;
    m.flush = flush;
    m.unit_disp_valid = unit_disp_valid;
    m.unit_disp = unit_disp;
    m.rq_ready = rq_ready;
    m.vrf_rq_valid = vrf_rq_valid;
    m.vrf_rq = vrf_rq;
    m.slot_older = slot_older;
    m.mem_idle = mem_idle;
  endfunction

  task automatic step_cycle();
    @(negedge clk);
    m.begin_cycle();
    drive_inputs();
    #1;
    sample_outputs();
    m.end_cycle();
  endtask

  task automatic run_until_drained();
    while (!m.drained()) step_cycle();
    repeat (3) step_cycle();
    if (!mem_idle || commit_ptr.valid) m.fail("sequencer not idle after the run");
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    m.clear_inputs();
    m.reset_model();
    drive_inputs();
    repeat (cycles) begin
      @(negedge clk);
      m.cycle++;
      #1;
      if (disp_ready !== 1'b0 || unit_disp_valid !== '0 || vrf_rq_valid !== '0 ||
          rq_ready !== '0 || flush.valid !== 1'b0 || commit_ptr.valid !== 1'b0 ||
          mem_idle !== 1'b1) begin
        m.fail("outputs not quiet in reset");
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_info[slot].valid !== 1'b0) m.fail("slot valid in reset");
      end
    end
    // Release just after a rising edge, so the next cycle is the first one out of reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    m.last_progress = m.cycle;
  endtask

  task automatic run_program(insn_c insns[$]);
    m.random_program = 1'b0;
    foreach (insns[index]) m.backlog.push_back(insns[index]);
    run_until_drained();
  endtask


  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  // R1: two producers of one register in flight
  task automatic test_r1(int emul);
    insn_c insns[$];
    insn_c first = m.make_compute("vfmacc", UNIT_FMA, 0, 3, 8, emul, -1, 16, emul, 1, 0, -1);
    insn_c reader = m.make_compute(
        "vfadd", UNIT_FDIV, 0, 3, 24, emul, (emul == 1) ? 9 : -1, 8, emul, 0, 0, -1
    );
    insn_c second = m.make_compute(
        "vmacc", UNIT_IMUL, 0, 3, 8, emul, -1, (emul > 4) ? 0 : 16 + emul, emul, 1, 0, -1
    );
    insn_c store = m.make_mem("vse64", 1, 8, emul, 1, -1, 0, 3);
    m.lat_min[WP_FMA] = 6;
    m.lat_max[WP_FMA] = 8;
    m.lat_min[WP_IMUL] = 1;
    m.lat_max[WP_IMUL] = 1;
    insns = '{first, reader, second, store};
    run_program(insns);
    m.expect_reads_after_writes(reader, first, m.reg_groups(8, emul));
    m.expect_reads_after_writes(store, second, m.reg_groups(8, emul));
    for (int group = 16; group < 16 + 2 * emul; group++) begin
      m.expect_after("second producer waits for the first (WAW)", m.dst_at(second.id, group),
                     m.written_at(first.id, group));
      m.expect_after("second producer waits for the reader (WAR)", m.dst_at(second.id, group),
                     m.released_at(reader.id, group));
    end
  endtask

  task automatic test_r1_stream();
    insn_c insns[$];
    for (int index = 0; index < 24; index++) begin
      int unit = m.chance(50) ? int'(UNIT_FMA) : int'(UNIT_IMUL);
      int emul = m.chance(50) ? 1 : 8;
      int vs2 = 16 + (index % 2) * 8;
      bit masked = m.chance(30);
      insns.push_back(m.make_compute("acc", unit, 0, 3, 8, emul, -1, vs2, emul, 1, masked, -1));
      if (m.chance(50))
        insns.push_back(m.make_compute("use", UNIT_IALU, 0, 3, 24, 1, 8, 9, 1, 0, 0, -1));
    end
    insns.push_back(m.make_mem("vse64", 1, 8, 8, 1, -1, 0, 3));
    run_program(insns);
  endtask

  // R2: a short producer behind a long one
  task automatic test_r2(int short_steps, int short_unit);
    insn_c insns[$];
    insn_c divide = m.make_compute("vfdiv", UNIT_FDIV, 0, 3, 8, 8, 24, 16, 8, 0, 0, -1);
    insn_c short_op = m.make_compute("short", short_unit, 0, 3, 8, 8, -1, 16, 8, 0, 0, short_steps);
    insn_c store = m.make_mem("vse64", 1, 8, 8, 1, -1, 0, 3);
    m.lat_min[WP_FDIV] = 20;
    m.lat_max[WP_FDIV] = 30;
    insns = '{divide, short_op, store};
    run_program(insns);
    m.expect_reads_after_writes(store, divide, m.reg_groups(8, 8));
    m.expect_reads_after_writes(store, short_op, m.reg_groups(8, 8));
    for (int group = 16; group < 16 + short_steps; group++) begin
      m.expect_after("short producer write waits for the long one", m.dst_at(short_op.id, group),
                     m.written_at(divide.id, group));
    end
  endtask

  // An instruction with no active element comes from decode with no groups.
  // Behind a long divide of its own unit it completes after the divide, and a
  // reader of its destination, a writer of its source and a writer of v0 (its
  // mask) are forwarded before the divide writes anything.
  task automatic test_vl0_free();
    insn_c insns[$];
    insn_c divide = m.make_compute("vfdiv", UNIT_FDIV, 0, 3, 8, 8, 24, 16, 8, 0, 0, -1);
    insn_c empty = m.make_compute("vfdiv.vl0", UNIT_FDIV, 0, 3, 4, 2, 2, 2, 2, 0, 1, 0);
    insn_c reader = m.make_compute("vadd", UNIT_IALU, 0, 3, 6, 2, -1, 4, 2, 0, 0, -1);
    insn_c source = m.make_compute("vmul", UNIT_IMUL, 0, 3, 2, 2, -1, 4, 2, 0, 0, -1);
    insn_c mask = m.make_compute("vmseq", UNIT_PERM, 0, 3, 0, 1, -1, 4, 2, 0, 0, 1);
    int first_write;
    empty.rd_groups = '0;
    empty.wr_groups = '0;
    empty.behind = divide;
    m.quiet_knobs();
    m.lat_min[WP_FDIV] = 40;
    m.lat_max[WP_FDIV] = 40;
    insns = '{divide, empty, reader, source, mask};
    run_program(insns);
    first_write = m.written_at(divide.id, 16);
    for (int group = 16; group < 32; group++) begin
      if (m.written_at(divide.id, group) < first_write) first_write = m.written_at(divide.id, group);
    end
    m.expect_after("empty instruction completes after the divide", empty.cpl_at, divide.cpl_at);
    for (int group = 8; group < 12; group++) begin
      m.expect_after("reader of the empty destination waits for no divide write", first_write,
                     m.read_at(reader.id, group));
    end
    for (int group = 4; group < 8; group++) begin
      m.expect_after("writer of the empty source waits for no divide write", first_write,
                     m.dst_at(source.id, group));
    end
    m.expect_after("writer of v0 waits for no divide write", first_write, m.dst_at(mask.id, 0));
  endtask

  // R4a: WAR on v0 is released by the last masked step only
  task automatic test_r4_mask();
    insn_c insns[$];
    insn_c load = m.make_mem("vle64", 0, 16, 8, 1, -1, 0, 3);
    insn_c add = m.make_compute("vfadd.m", UNIT_FMA, 0, 3, 8, 8, 8, 16, 8, 0, 1, -1);
    insn_c compare = m.make_compute("vmflt", UNIT_FDIV, 0, 3, 0, 1, -1, 24, 1, 0, 0, 1);
    insns = '{load, add, compare};
    run_program(insns);
    m.expect_reads_after_writes(add, load, m.reg_groups(16, 8));
    m.expect_after("compare writes v0 after the last masked read", m.dst_at(compare.id, 0),
                   m.released_at(add.id, 0));
    foreach (add.steps[index]) begin
      if (add.steps[index].req.mask_last && index != add.steps.size() - 1) begin
        m.fail("mask_last set before the last step");
      end
    end
  endtask

  // R4b: index WAR is released by the data phase, not by the pre-pass
  task automatic test_r4_index();
    insn_c insns[$];
    insn_c load = m.make_mem("vluxei64", 0, 8, 1, 1, 4, 0, 3);
    insn_c add = m.make_compute("vadd.vx", UNIT_IALU, 0, 3, 4, 1, -1, 4, 1, 0, 0, -1);
    m.plan_prepass(load, PP_CLEAR, 0, 0);
    load.pp_delay = 2;
    m.lat_min[WP_LSD] = 20;
    m.lat_max[WP_LSD] = 20;
    insns = '{load, add};
    m.p_present = 30;
    run_program(insns);
    for (int group = 8; group < 10; group++) begin
      m.expect_after("index overwrite waits for the data-phase read", m.dst_at(add.id, group),
                     m.released_at(load.id, group));
    end
  endtask

  // Second review case 3: producers of different LMUL under one operand
  task automatic test_s3();
    insn_c insns[$];
    insn_c low = m.make_compute("vdiv.m2", UNIT_FDIV, 0, 3, 8, 2, -1, 24, 2, 0, 0, -1);
    insn_c high = m.make_compute("vadd.m2", UNIT_IALU, 0, 3, 10, 2, -1, 28, 2, 0, 0, -1);
    insn_c wide = m.make_compute("vadd.m4", UNIT_FMA, 0, 3, 16, 4, -1, 8, 4, 0, 0, -1);
    insn_c covering = m.make_compute("vdiv.m4", UNIT_FDIV, 0, 3, 8, 4, -1, 24, 4, 0, 0, -1);
    insn_c part = m.make_compute("vadd.m2b", UNIT_IALU, 0, 3, 10, 2, -1, 28, 2, 0, 0, -1);
    insn_c again = m.make_compute("vadd.m4b", UNIT_FMA, 0, 3, 20, 4, 8, -1, 4, 0, 0, -1);
    m.lat_min[WP_FDIV] = 10;
    m.lat_max[WP_FDIV] = 15;
    insns = '{low, high, wide, covering, part, again};
    run_program(insns);
    m.expect_reads_after_writes(wide, low, m.reg_groups(8, 2));
    m.expect_reads_after_writes(wide, high, m.reg_groups(10, 2));
    m.expect_reads_after_writes(again, covering, m.reg_groups(8, 4));
    m.expect_reads_after_writes(again, part, m.reg_groups(10, 2));
    for (int group = 20; group < 24; group++) begin
      m.expect_after("m2 producer waits for the m4 producer", m.dst_at(part.id, group),
                     m.written_at(covering.id, group));
    end
  endtask

  // Second review case 4: segment load writes its groups interleaved and in parts
  task automatic test_s4();
    insn_c insns[$];
    insn_c load = m.make_mem("vlseg2e64", 0, 8, 2, 2, -1, 0, 3);
    insn_c second = m.make_compute("use.v10", UNIT_IALU, 0, 3, 24, 2, -1, 10, 2, 0, 0, -1);
    insn_c first = m.make_compute("use.v8", UNIT_FMA, 0, 3, 28, 2, -1, 8, 2, 0, 0, -1);
    m.lat_min[WP_LSD] = 3;
    m.lat_max[WP_LSD] = 6;
    insns = '{load, second, first};
    run_program(insns);
    m.expect_reads_after_writes(second, load, m.reg_groups(10, 2));
    m.expect_reads_after_writes(first, load, m.reg_groups(8, 2));
  endtask

  // R6: a kill in every cycle of the pointer's pre-pass, before and after its
  // first move. The flush comes in the cycle after kill_i, and a first move
  // raised in the kill_i cycle itself already keeps the pointer.
  task automatic test_r6();
    int flushed_with = 0;
    int kept_with = 0;
    int moved_in_kill_cycle = 0;
    for (int offset = 1; offset <= 40; offset++) begin
      insn_c insns[$];
      insn_c load;
      insn_c younger_store;
      insn_c younger_load;
      int start;
      bit moved_before;
      apply_reset(2);
      load = m.make_mem("vluxei64", 0, 8, 8, 1, 8, 0, 3);
      m.plan_prepass(load, PP_CLEAR, 0, 4);
      load.pp_delay = 25;
      younger_store = m.make_mem("vse64", 1, 24, 1, 1, -1, 0, 3);
      younger_load = m.make_mem("vle64", 0, 26, 1, 1, -1, 0, 3);
      insns = '{load, younger_store, younger_load};
      m.random_program = 1'b0;
      foreach (insns[index]) m.backlog.push_back(insns[index]);
      start = m.cycle;
      m.kill_at = start + offset;
      while (m.cycle < start + offset - 1) step_cycle();
      moved_before = load.moved;
      step_cycle();
      if (kill !== 1'b1) m.fail("kill not raised at its planned cycle");
      if (flush.valid !== 1'b0) m.fail("flush in the cycle of kill_i");
      step_cycle();
      if (flush.valid !== 1'b1) m.fail("no flush in the cycle after kill_i");
      if (m.model_ptr_valid && m.model_ptr == load) begin
        if (flush.slots[load.slot] == load.moved) begin
          m.fail($sformatf("pointer flushed %0d after moved %0d", flush.slots[load.slot], load.moved
                 ));
        end
        if (younger_store.dispatched && !younger_store.flushed && !flush.slots[younger_store.slot])
        begin
          m.fail("store younger than the pointer not flushed");
        end
        if (flush.slots[load.slot]) flushed_with++;
        else kept_with++;
        if (!moved_before && load.moved && !flush.slots[load.slot]) moved_in_kill_cycle++;
      end
      run_until_drained();
    end

    // Kill raised in exactly the cycle of the pointer's first move, for a load
    // (first register write) and a store (first burst)
    for (int run = 0; run < 8; run++) begin
      insn_c insns[$];
      insn_c pointer;
      insn_c younger;
      bit store = run[0];
      apply_reset(2);
      pointer = store ? m.make_mem("vse64", 1, 8, 8, 1, -1, 0, 3) :
          m.make_mem("vle64", 0, 8, 8, 1, -1, 0, 3);
      m.plan_prepass(pointer, PP_CLEAR, 0, 4);
      pointer.pp_delay = 30;
      younger = m.make_mem("vle64", 0, 26, 1, 1, -1, 0, 3);
      insns = '{pointer, younger};
      m.random_program = 1'b0;
      foreach (insns[index]) m.backlog.push_back(insns[index]);
      m.kill_on_move = pointer;
      while (kill !== 1'b1 && !pointer.pp_done) step_cycle();
      if (kill === 1'b1) begin
        if (!pointer.moved) m.fail("kill_i cycle was not the first move");
        step_cycle();
        if (flush.valid !== 1'b1) m.fail("no flush in the cycle after kill_i");
        if (flush.slots[pointer.slot])
          m.fail("pointer flushed after a first move in the kill_i cycle");
        if (younger.dispatched && !flush.slots[younger.slot]) m.fail("younger load not flushed");
        moved_in_kill_cycle++;
      end
      m.kill_on_move = null;
      run_until_drained();
    end

    if (flushed_with == 0 || kept_with == 0 || moved_in_kill_cycle < 4) begin
      m.fail($sformatf(
             "kill offsets missed a case: flushed %0d kept %0d moved in kill_i cycle %0d",
             flushed_with,
             kept_with,
             moved_in_kill_cycle
             ));
    end
    $display(
        "r6: pointer flushed in %0d runs, kept after its first move in %0d, %0d of them moved in the kill_i cycle",
        flushed_with, kept_with, moved_in_kill_cycle);
  endtask

  // A faulted pre-pass holds every dispatch, memory uops included, until the
  // slot leaves after the kill
  task automatic test_fault_hold();
    insn_c insns[$];
    insn_c older = m.make_compute("vadd", UNIT_IALU, 0, 3, 2, 1, -1, 4, 1, 0, 0, -1);
    insn_c load = m.make_mem("vle64", 0, 8, 4, 1, -1, 0, 3);
    insn_c load2 = m.make_mem("vle64.b", 0, 16, 1, 1, -1, 0, 3);
    insn_c younger = m.make_compute("vfadd", UNIT_FMA, 0, 3, 20, 1, -1, 8, 1, 0, 0, -1);
    insn_c store = m.make_mem("vse64", 1, 24, 1, 1, -1, 0, 3);
    m.plan_prepass(load, PP_FAULT, 2, 0);
    load.pp_delay = 10;
    m.random_program = 1'b0;
    m.backlog.push_back(older);
    m.backlog.push_back(load);
    while (!load.fault) step_cycle();

    // Younger uops arrive only now, so the memory ones meet the hold itself
    m.backlog.push_back(load2);
    m.backlog.push_back(younger);
    m.backlog.push_back(store);
    while (!(load.retired && load.complete)) begin
      step_cycle();
      if (m.kill_at > 0) m.kill_at = m.cycle + 20;
    end
    repeat (10) begin
      step_cycle();
      if (m.kill_at > 0 && m.kill_at <= m.cycle + 1) m.kill_at = m.cycle + 5;
      if (!slot_info[load.slot].valid || !commit_ptr.valid || commit_ptr.slot != load.slot) begin
        m.fail("faulted slot left before the kill");
      end
    end
    if (m.presented != load2) m.fail("memory uop not waiting at the hold");
    m.kill_at = m.cycle + 1;
    step_cycle();
    step_cycle();
    if (!flush.valid) m.fail("kill missing");
    if (flush.slots[load.slot]) m.fail("faulted pointer flushed");
    run_until_drained();
    if (m.dispatches_in_fault != 0) m.fail("dispatch while a pre-pass fault was held");
    if (load2.dispatched || younger.dispatched || store.dispatched) begin
      m.fail("uop behind the fault was dispatched");
    end
  endtask

  // A faulted load still writing the elements below its fault after the kill
  // neither holds dispatch nor stays the pointer, so a later interrupt kill
  // keeps what was decoded after the first one
  task automatic test_fault_release();
    insn_c load = m.make_mem("vle64", 0, 8, 4, 1, -1, 0, 3);
    insn_c younger = m.make_compute("vadd", UNIT_IALU, 0, 3, 20, 1, -1, 24, 1, 0, 0, -1);
    insn_c store = m.make_mem("vse64", 1, 26, 1, 1, -1, 0, 3);
    m.plan_prepass(load, PP_FAULT, 6, 6);
    load.pp_delay = 2;
    m.lat_min[WP_LSD] = 80;
    m.lat_max[WP_LSD] = 80;
    m.random_program = 1'b0;
    m.backlog.push_back(load);
    while (!load.survived) step_cycle();
    if (load.complete) m.fail("faulted load completed before the window opened");
    step_cycle();
    if (commit_ptr.valid) m.fail("faulted slot still the pointer after its kill");

    m.backlog.push_back(younger);
    m.backlog.push_back(store);
    while (!younger.dispatched && !load.complete) step_cycle();
    if (!younger.dispatched) m.fail("dispatch held by a faulted slot after its kill");
    if (load.complete) m.fail("faulted load completed before the younger uop dispatched");

    m.kill_at = m.cycle + 1;
    step_cycle();
    step_cycle();
    if (flush.valid !== 1'b1) m.fail("no flush for the interrupt kill");
    if (flush.slots[load.slot] || (younger.dispatched && flush.slots[younger.slot])) begin
      m.fail("interrupt kill flushed the faulted load or the uop decoded after its kill");
    end
    run_until_drained();
  endtask

  // Last hazard clearing to forward, in cycles, on a chain of in-order readers.
  // The producer writes every third cycle, so the consumer and the overwrite
  // are already waiting when each of their hazards clears.
  task automatic test_forward_latency();
    insn_c insns[$];
    insn_c producer = m.make_compute("vadd.m8", UNIT_IALU, 0, 3, 8, 8, -1, 16, 8, 0, 0, -1);
    insn_c consumer = m.make_compute("vfmul.m8", UNIT_FMA, 0, 3, 24, 8, -1, 8, 8, 0, 0, -1);
    insn_c overwrite = m.make_compute("vmul.m8", UNIT_IMUL, 0, 3, 8, 8, -1, 0, 8, 0, 0, -1);
    int worst = 0;
    int measured = 0;
    m.quiet_knobs();
    m.lat_min[WP_IALU] = 3;
    m.lat_max[WP_IALU] = 3;
    m.write_gap[WP_IALU] = 3;
    insns = '{producer, consumer, overwrite};
    run_program(insns);
    foreach (consumer.steps[index]) begin
      step_c step = consumer.steps[index];
      int group = int'(step.req.b.group);
      measured += m.measure(step, m.written_at(producer.id, group), "RAW read", worst);
    end
    foreach (overwrite.steps[index]) begin
      step_c step = overwrite.steps[index];
      int group = int'(step.req.dst_group);
      int clear = m.written_at(producer.id, group);
      if (m.released_at(consumer.id, group) > clear) clear = m.released_at(consumer.id, group);
      measured += m.measure(step, clear, "WAR and WAW write", worst);
    end
    if (measured < 24) m.fail($sformatf("only %0d waiting requests measured", measured));
    $display(
        "forward latency: %0d waiting requests, each forwarded %0d cycle after its last hazard cleared",
        measured, worst);
  endtask

  // Random hazard streams with a reset in the middle and an access right after
  // it. The dispatch ready is a register that rises in the first cycle after
  // the release, so the uop is taken in the second and offered in the third.
  task automatic test_reset_mid();
    insn_c first;
    m.num_insns = 150;
    while (m.generated < 80) step_cycle();
    apply_reset(3);
    first = m.make_compute("after.reset", UNIT_IALU, 0, 3, 2, 1, -1, 4, 1, 0, 0, -1);
    first.uop = m.make_uop(first);
    m.presented = first;
    m.p_unit_ready = 100;
    step_cycle();
    step_cycle();
    if (!first.dispatched) m.fail("uop not taken in the second cycle after reset");
    step_cycle();
    if (unit_disp_valid[UNIT_IALU] !== 1'b1) m.fail("uop not offered in the third cycle after reset");
    m.p_unit_ready = 80;
    run_until_drained();
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------
  initial begin
    int seed = 1;
    m = new();
    m.cycle = 0;
    m.failures = 0;
    if (!$value$plusargs("test=%s", m.test_name)) m.test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    m.rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'h2545_f491_4f6c_dd1d);
    void'(m.rnd(1));
    rst_n = 1'b0;
    m.clear_inputs();
    m.reset_model();
    drive_inputs();
    repeat (3) @(posedge clk);
    apply_reset(2);

    case (m.test_name)
      "random": begin
        run_until_drained();
      end
      "random_kill": begin
        m.p_fault = 8;
        m.p_kill_permille = 15;
        m.p_partial = 40;
        run_until_drained();
      end
      "random_stress": begin
        m.num_insns = 1500;
        m.p_unit_ready = 40;
        m.p_vrf_ready = 40;
        m.p_present = 60;
        m.p_retire = 50;
        m.p_mem = 45;
        m.read_delay_max = 4;
        m.p_fault = 4;
        m.p_kill_permille = 5;
        run_until_drained();
      end
      "random_dense": begin
        m.allow_high_regs = 1'b0;
        m.p_issue = 100;
        m.p_unit_ready = 100;
        m.p_vrf_ready = 100;
        m.p_present = 100;
        m.p_retire = 100;
        m.read_delay_max = 0;
        run_until_drained();
      end
      "r1_two_producers": begin
        test_r1(1);
        test_r1(8);
        test_r1_stream();
      end
      "r2_skip": begin
        test_r2(1, UNIT_IALU);
        test_r2(0, UNIT_IALU);
        test_r2(2, UNIT_PERM);
      end
      "r4_mask_war": test_r4_mask();
      "r4_index_war": test_r4_index();
      "s3_mixed_lmul": test_s3();
      "s4_segment_order": test_s4();
      "r6_kill_moved": test_r6();
      "fault_hold": test_fault_hold();
      "fault_release": test_fault_release();
      "forward_latency": test_forward_latency();
      "vl0_free": test_vl0_free();
      "reset_mid": test_reset_mid();
      default: m.fail($sformatf("unknown test %s", m.test_name));
    endcase

    m.print_stats();
    if (m.failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "test %s failed", m.test_name);
    end
  end

endmodule
