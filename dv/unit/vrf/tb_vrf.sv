// Unit testbench of the vector register file
module tb_vrf;
  import mvu_pkg::*;

  localparam int NumOpnds = 3;
  localparam int NumLocks = NumOpnds + 2;
  localparam int GroupBits = 256;
  localparam int WatchdogCycles = 400_000;

  // Requester rows as the specification lists them: operands read (bit 0 is
  // a), widest spread of a, b and c, and mask bits. A request never goes
  // beyond its row, because the register file builds nothing else.
  localparam bit [NumOpnds-1:0] RowReads[NUM_RQ] = '{
      3'b011,
      3'b111,
      3'b111,
      3'b011,
      3'b011,
      3'b001,
      3'b001,
      3'b000,
      3'b001
  };
  localparam int RowRatio[NUM_RQ][NumOpnds] = '{
      '{1, 3, 0},
      '{1, 1, 0},
      '{1, 1, 0},
      '{0, 1, 0},
      '{0, 1, 0},
      '{0, 0, 0},
      '{0, 0, 0},
      '{0, 0, 0},
      '{0, 0, 0}
  };
  localparam bit RowMask[NUM_RQ] = '{default: 1'b1};
  // The FMA requester, whose vs2 reads up to two groups ahead
  localparam int FmaRq = 2;

  localparam int LockNone = 0;
  localparam int LockRdDone = 1;
  localparam int LockBeat = 2;

  // Expected life of one operand request
  class beat_rec;
    op_req_t                  req;
    opnd_t                    expected;
    logic    [NUM_GROUPS-1:0] release_groups;
    bit                       rd_seen;
    int                       present_cycle;
    int                       expect_accept;
    int                       expect_beat;
    int                       lock_group     [NumLocks];
    int                       lock_kind      [NumLocks];

    function new();
      req = '0;
      expected = '0;
      release_groups = '0;
      rd_seen = 0;
      present_cycle = 0;
      expect_accept = -1;
      expect_beat = -1;
      foreach (lock_kind[i]) begin
        lock_kind[i]  = LockNone;
        lock_group[i] = 0;
      end
    endfunction
  endclass

  // A directed write and the read that follows it in the next cycle
  class write_rec;
    wr_req_t req;
    int      follow_rq;
    beat_rec follow;

    function new();
      req = '0;
      follow_rq = -1;
      follow = null;
    endfunction
  endclass

  // Clock and DUT
  logic clk = 1'b0;
  logic reset_drv_n = 1'b0;
  logic power_up = 1'b1;
  logic rst_n;

  // Falling reset edge at time 1, so the asynchronous reset takes effect before the first clock
  assign rst_n = reset_drv_n | power_up;
  initial #1 power_up = 1'b0;
  always #5 clk = ~clk;

  flush_t                  flush;
  logic    [NUM_SLOTS-1:0] slot_older            [NUM_SLOTS];
  logic    [   NUM_RQ-1:0] rq_valid;
  logic    [   NUM_RQ-1:0] rq_ready;
  op_req_t                 rq                    [   NUM_RQ];
  logic    [   NUM_RQ-1:0] opnd_valid;
  logic    [   NUM_RQ-1:0] opnd_ready;
  logic    [   NUM_RQ-1:0] ready_base;
  bit                      ready_waits_valid = 0;

  // A unit may raise ready only while a beat is offered
  assign opnd_ready = ready_base & (ready_waits_valid ? opnd_valid : '1);
  opnd_t                 opnd      [NUM_RQ];
  logic     [NUM_WP-1:0] wr_valid;
  logic     [NUM_WP-1:0] wr_ready;
  wr_req_t               wr        [NUM_WP];
  wr_done_t              wr_done   [NUM_WP];
  rd_done_t              rd_done   [NUM_RQ];

  mvu_vrf u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .flush_i     (flush),
    .slot_older_i(slot_older),
    .rq_valid_i  (rq_valid),
    .rq_ready_o  (rq_ready),
    .rq_i        (rq),
    .opnd_valid_o(opnd_valid),
    .opnd_ready_i(opnd_ready),
    .opnd_o      (opnd),
    .wr_valid_i  (wr_valid),
    .wr_ready_o  (wr_ready),
    .wr_i        (wr),
    .wr_done_o   (wr_done),
    .rd_done_o   (rd_done)
  );

  tb_coverage_reset u_coverage_reset (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  // Knobs, in percent per cycle unless noted
  int                        p_inst = 50;
  int                        p_req = 70;
  int                        p_op = 60;
  int                        p_spread = 25;
  int                        p_reuse = 80;
  int                        p_mask = 35;
  int                        p_dst_only = 5;
  int                        p_write = 40;
  int                        p_narrow = 25;
  int                        p_mask_write = 25;
  int                        p_ready = 85;
  int                        p_flush_permille = 0;
  int                        reset_permille = 0;
  logic      [NUM_BANKS-1:0] bank_set = '1;
  bit                        gen_enable = 0;
  bit                        verbose = 0;
  bit                        hold_ready           [    NUM_RQ];

  // Register file model, 64 groups of 256 bits in the specified layout
  logic      [GroupBits-1:0] model                [NUM_GROUPS];
  int                        read_lock            [NUM_GROUPS];
  bit                        write_lock           [NUM_GROUPS];

  // Slot ages and use
  int                        slot_seq             [ NUM_SLOTS];
  int                        slot_refs            [ NUM_SLOTS];
  int                        slot_seq_drv         [ NUM_SLOTS];
  int                        age_counter;

  // Requester state
  bit                        drv_valid            [    NUM_RQ];
  beat_rec                   drv_rec              [    NUM_RQ];
  beat_rec                   exp_q                [    NUM_RQ] [       $];
  beat_rec                   directed_q           [    NUM_RQ] [       $];
  bit                        inst_active          [    NUM_RQ];
  int                        inst_slot            [    NUM_RQ];
  int                        inst_left            [    NUM_RQ];
  bit                        run_active           [    NUM_RQ] [NumOpnds];
  opnd_sel_t                 run_sel              [    NUM_RQ] [NumOpnds];
  logic      [GroupBits-1:0] last_raw             [    NUM_RQ] [NumOpnds];
  bit                        last_valid           [    NUM_RQ] [NumOpnds];
  bit                        prev_stall           [    NUM_RQ];
  opnd_t                     prev_opnd            [    NUM_RQ];
  bit                        ready_drv            [    NUM_RQ];

  // Write port state
  bit                        wdrv_valid           [    NUM_WP];
  write_rec                  wdrv_rec             [    NUM_WP];
  write_rec                  wdir_q               [    NUM_WP] [       $];

  flush_t                    flush_drv;
  int                        flush_gap;
  int                        reset_request;
  int                        reset_hold;
  int                        since_reset;
  int                        cyc;
  int                        last_beat_cycle;
  int                        flush_at;
  logic      [NUM_SLOTS-1:0] flush_at_slots;

  // Counters for the summary
  int                        n_beats;
  int                        n_writes;
  int                        n_flushes;
  int                        n_flushed_beats;
  int                        n_resets;
  int                        n_spread;
  int                        n_conflict_beats;

  // Checks and helpers
  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cyc);
    $fatal(1);
  endfunction

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  // Bank of a group from its register number, written from the specification
  function automatic int tb_bank(int group);
    int vreg;
    int high;
    int low;
    vreg = group >> 1;
    high = ((vreg >> 4) ^ (vreg >> 1)) & 1;
    low  = ((vreg >> 3) ^ (vreg >> 2) ^ vreg) & 1;
    return high * 2 + low;
  endfunction

  function automatic bit slot_flushed(flush_t f, int slot);
    return f.valid && f.slots[slot];
  endfunction

  function automatic opnd_sel_t sel_of(op_req_t req, int opnd);
    case (opnd)
      0: return req.a;
      1: return req.b;
      default: return req.c;
    endcase
  endfunction

  function automatic void set_sel(ref op_req_t req, input int opnd, input opnd_sel_t sel);
    case (opnd)
      0: req.a = sel;
      1: req.b = sel;
      default: req.c = sel;
    endcase
  endfunction

  function automatic logic [GroupBits-1:0] beat_field(opnd_t beat, int opnd);
    case (opnd)
      0: return beat.a;
      1: return beat.b;
      default: return beat.c;
    endcase
  endfunction

  // Narrow source element p*M+j goes to destination element j
  function automatic logic [GroupBits-1:0] tb_spread(logic [GroupBits-1:0] raw, int eew_bits,
                                                     int ratio, int part, bit sext);
    logic [GroupBits-1:0] out;
    int dst_bits;
    int count;
    if (ratio == 0) return raw;
    dst_bits = eew_bits << ratio;
    count = (GroupBits / eew_bits) >> ratio;
    out = '0;
    for (int j = 0; j < count; j++) begin
      int src_base;
      src_base = (part * count + j) * eew_bits;
      for (int b = 0; b < dst_bits; b++) begin
        if (b < eew_bits) out[j*dst_bits+b] = raw[src_base+b];
        else out[j*dst_bits+b] = sext ? raw[src_base+eew_bits-1] : 1'b0;
      end
    end
    return out;
  endfunction

  // The window runs from the base to the end of its 32-element block
  function automatic logic [MASK_STEP_W-1:0] tb_mask(int base);
    logic [MASK_STEP_W-1:0] bits;
    for (int k = 0; k < MASK_STEP_W; k++) begin
      int index;
      index = base + k;
      if (index / MASK_STEP_W == base / MASK_STEP_W)
        bits[k] = model[index/GroupBits][index%GroupBits];
      else bits[k] = 1'b0;
    end
    return bits;
  endfunction

  function automatic void model_write(wr_req_t w);
    int g;
    g = int'(w.group);
    case (w.kind)
      WR_FULL: begin
        for (int i = 0; i < GROUP_BYTES; i++) begin
          if (w.be[i]) model[g][8*i+:8] = w.data[8*i+:8];
        end
      end
      WR_NARROW: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int i = 0; i < 4; i++) begin
            if (w.be[8*lane+i]) begin
              model[g][128*int'(w.half)+32*lane+8*i+:8] = w.data[64*lane+8*i+:8];
            end
          end
        end
      end
      WR_MASK: begin
        for (int k = 0; k < 32; k++) begin
          if (w.be[k] && int'(w.bit_offset) + k < GroupBits) begin
            model[g][int'(w.bit_offset)+k] = w.data[k];
          end
        end
      end
      default: fail("testbench drove an unknown write kind");
    endcase
  endfunction

  // Read locks stand for the sequencer's WAR and RAW checks
  function automatic void place_locks(beat_rec rec);
    int n;
    n = 0;
    for (int k = 0; k < NumOpnds; k++) begin
      opnd_sel_t sel;
      sel = sel_of(rec.req, k);
      if (sel.valid && sel.read) begin
        if (write_lock[sel.group]) fail("read presented on a group being written");
        read_lock[sel.group]++;
        rec.lock_group[n] = int'(sel.group);
        rec.lock_kind[n]  = sel.last ? LockRdDone : LockBeat;
        n++;
      end
    end
    if (rec.req.mask_valid) begin
      int first;
      int second;
      first  = int'(rec.req.mask_base) / GroupBits;
      second = (int'(rec.req.mask_base) + MASK_STEP_W - 1) / GroupBits;
      if (write_lock[first]) fail("mask presented on a v0 group being written");
      read_lock[first]++;
      rec.lock_group[n] = first;
      rec.lock_kind[n]  = rec.req.mask_last ? LockRdDone : LockBeat;
      n++;
      if (second != first && second < 2) begin
        if (write_lock[second]) fail("mask presented on a v0 group being written");
        read_lock[second]++;
        rec.lock_group[n] = second;
        rec.lock_kind[n]  = LockBeat;
      end
    end
  endfunction

  function automatic void drop_locks(beat_rec rec, int kind);
    for (int i = 0; i < NumLocks; i++) begin
      if (rec.lock_kind[i] != LockNone && (kind == LockNone || rec.lock_kind[i] == kind)) begin
        read_lock[rec.lock_group[i]]--;
        if (read_lock[rec.lock_group[i]] < 0) fail("testbench lock count below zero");
        rec.lock_kind[i] = LockNone;
      end
    end
  endfunction

  function automatic bit slot_busy(int slot);
    if (slot_refs[slot] != 0) return 1;
    for (int r = 0; r < NUM_RQ; r++) begin
      if (inst_active[r] && inst_slot[r] == slot) return 1;
    end
    return 0;
  endfunction

  function automatic int pick_read_group();
    for (int tries = 0; tries < 64; tries++) begin
      int g;
      g = rnd(NUM_GROUPS);
      if (!write_lock[g] && bank_set[tb_bank(g)]) return g;
    end
    return -1;
  endfunction

  function automatic int pick_write_group();
    for (int tries = 0; tries < 16; tries++) begin
      int g;
      g = rnd(NUM_GROUPS);
      if (!write_lock[g] && read_lock[g] == 0) return g;
    end
    return -1;
  endfunction

  function automatic logic [GroupBits-1:0] random_group_data();
    logic [GroupBits-1:0] data;
    for (int i = 0; i < GroupBits / 32; i++) data[32*i+:32] = $urandom();
    return data;
  endfunction

  function automatic opnd_sel_t random_sel(int group, int row_ratio);
    opnd_sel_t sel;
    int ratio_max;
    sel = '0;
    sel.valid = 1'b1;
    sel.read = 1'b1;
    sel.group = GROUP_IDX_W'(group);
    sel.last = chance(50);
    sel.eew = vsew_e'(rnd(4));
    ratio_max = 3 - int'(sel.eew);
    if (ratio_max > row_ratio) ratio_max = row_ratio;
    if (ratio_max > 0 && chance(p_spread)) begin
      sel.ratio = 2'(1 + rnd(ratio_max));
      sel.part  = 3'(rnd(1 << sel.ratio));
    end
    sel.sext = chance(50);
    return sel;
  endfunction

  // Mask windows start on a multiple of four elements
  function automatic int random_mask_base();
    if (chance(50)) return 32 * rnd(16);
    return 4 * rnd(2 * GroupBits / 4);
  endfunction

  // Requesters whose row reads all the operands in want (bit 0 is a)
  function automatic int pick_requester(bit [NumOpnds-1:0] want);
    int fits[$];
    for (int r = 0; r < NUM_RQ; r++) begin
      if ((RowReads[r] & want) == want) fits.push_back(r);
    end
    return fits[rnd(fits.size())];
  endfunction

  // Random request of requester r on its current instruction
  function automatic beat_rec random_request(int r);
    beat_rec rec;
    rec = new();
    rec.req.slot = SLOT_W'(inst_slot[r]);
    rec.req.ctx = CTX_W'($urandom());
    if (!chance(p_dst_only)) begin
      for (int k = 0; k < NumOpnds; k++) begin
        opnd_sel_t sel;
        if (!RowReads[r][k] || !chance(p_op)) continue;
        if (run_active[r][k] && chance(p_reuse)) begin
          // Next beat of a spread source, from the reuse register
          sel = run_sel[r][k];
          sel.read = 1'b0;
          sel.part = sel.part + 1'b1;
          sel.last = chance(50);
          run_sel[r][k] = sel;
          if (4'(sel.part) + 4'd1 == (4'd1 << sel.ratio)) run_active[r][k] = 0;
        end else begin
          int g;
          g = pick_read_group();
          if (g < 0) continue;
          sel = random_sel(g, RowRatio[r][k]);
          if (sel.ratio != 0) begin
            sel.part = '0;
            run_active[r][k] = 1;
            run_sel[r][k] = sel;
          end else begin
            run_active[r][k] = 0;
          end
        end
        set_sel(rec.req, k, sel);
      end
      if (RowMask[r] && chance(p_mask)) begin
        int base;
        int first;
        int second;
        base   = random_mask_base();
        first  = base / GroupBits;
        second = (base + MASK_STEP_W - 1) / GroupBits;
        if (!write_lock[first] && (second > 1 || !write_lock[second])) begin
          rec.req.mask_valid = 1'b1;
          rec.req.mask_base  = ELEM_IDX_W'(base);
          rec.req.mask_last  = chance(50);
        end
      end
    end
    rec.req.dst_valid = chance(50);
    rec.req.dst_group = GROUP_IDX_W'(rnd(NUM_GROUPS));
    return rec;
  endfunction

  function automatic wr_req_t random_write(int g);
    wr_req_t w;
    int kind_pick;
    w = '0;
    w.slot = SLOT_W'(rnd(NUM_SLOTS));
    w.group = GROUP_IDX_W'(g);
    w.data = random_group_data();
    w.last = chance(50);
    w.half = chance(50);
    // Mask bits start on a multiple of four, as every step does
    w.bit_offset = 8'(4 * rnd(GroupBits / 4));
    for (int i = 0; i < GROUP_BYTES / 4; i++) w.be[4*i+:4] = 4'($urandom());
    kind_pick = rnd(100);
    if (kind_pick < p_narrow) begin
      w.kind = WR_NARROW;
    end else if (kind_pick < p_narrow + p_mask_write) begin
      w.kind = WR_MASK;
      // Keep enabled mask bits inside the group
      for (int k = 0; k < 32; k++) begin
        if (int'(w.bit_offset) + k >= GroupBits) w.be[k] = 1'b0;
      end
    end else begin
      w.kind = WR_FULL;
      if (chance(30)) w.be = '1;
    end
    return w;
  endfunction

  // Expected beat, computed when the request is accepted
  function automatic void expect_beat(int r, beat_rec rec);
    opnd_t e;
    e = '0;
    e.slot = rec.req.slot;
    e.ctx = rec.req.ctx;
    rec.release_groups = '0;
    for (int k = 0; k < NumOpnds; k++) begin
      opnd_sel_t sel;
      logic [GroupBits-1:0] raw;
      logic [GroupBits-1:0] value;
      sel   = sel_of(rec.req, k);
      value = '0;
      if (sel.valid) begin
        if (sel.read) begin
          raw = model[sel.group];
          last_raw[r][k] = raw;
          last_valid[r][k] = 1;
        end else begin
          if (!last_valid[r][k]) fail("testbench reused an operand never read");
          raw = last_raw[r][k];
        end
        value = tb_spread(raw, 8 << int'(sel.eew), int'(sel.ratio), int'(sel.part), sel.sext);
        if (sel.ratio != 0) n_spread++;
        if (sel.last) rec.release_groups[sel.group] = 1'b1;
      end
      case (k)
        0: e.a = value;
        1: e.b = value;
        default: e.c = value;
      endcase
    end
    if (rec.req.mask_valid) begin
      e.mask = tb_mask(int'(rec.req.mask_base));
      if (rec.req.mask_last) rec.release_groups[int'(rec.req.mask_base)/GroupBits] = 1'b1;
    end
    rec.expected = e;
  endfunction

  function automatic void clear_state();
    for (int r = 0; r < NUM_RQ; r++) begin
      drv_valid[r] = 0;
      exp_q[r].delete();
      directed_q[r].delete();
      inst_active[r] = 0;
      prev_stall[r]  = 0;
      hold_ready[r]  = 0;
      for (int k = 0; k < NumOpnds; k++) begin
        run_active[r][k] = 0;
        last_valid[r][k] = 0;
      end
    end
    for (int w = 0; w < NUM_WP; w++) begin
      wdrv_valid[w] = 0;
      wdir_q[w].delete();
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      read_lock[g]  = 0;
      write_lock[g] = 0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) slot_refs[s] = 0;
    flush_drv = '0;
    flush_at  = -1;
  endfunction

  // Observation of the cycle that just ended
  function automatic void observe_writes(int now, bit first_cycle);
    for (int w = 0; w < NUM_WP; w++) begin
      bit handshake;
      handshake = wdrv_valid[w] && wr_ready[w];
      if (wr_done[w].valid !== handshake)
        fail($sformatf("wr_done %0d does not match the write", w));
    end

    // Oldest slot first on every bank, lower port on a tie
    if (!first_cycle) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        int winner;
        winner = -1;
        for (int w = 0; w < NUM_WP; w++) begin
          if (wdrv_valid[w] && tb_bank(int'(wdrv_rec[w].req.group)) == bank) begin
            if (winner < 0 ||
                slot_seq_drv[wdrv_rec[w].req.slot] < slot_seq_drv[wdrv_rec[winner].req.slot]) begin
              winner = w;
            end
          end
        end
        for (int w = 0; w < NUM_WP; w++) begin
          if (wdrv_valid[w] && tb_bank(int'(wdrv_rec[w].req.group)) == bank) begin
            if (wr_ready[w] !== (w == winner)) begin
              fail($sformatf(
                   "bank %0d port %0d ready %b, the oldest write is on port %0d",
                   bank,
                   w,
                   wr_ready[w],
                   winner
                   ));
            end
          end
        end
      end
    end

    for (int w = 0; w < NUM_WP; w++) begin
      if (wdrv_valid[w] && wr_ready[w]) begin
        write_rec rec;
        rec = wdrv_rec[w];
        if (wr_done[w].slot !== rec.req.slot || wr_done[w].group !== rec.req.group ||
            wr_done[w].last !== rec.req.last) begin
          fail($sformatf("wr_done %0d fields differ from the write", w));
        end
        model_write(rec.req);
        write_lock[rec.req.group] = 0;
        wdrv_valid[w] = 0;
        n_writes++;
        if (rec.follow != null) begin
          rec.follow.present_cycle = now + 1;
          rec.follow.expect_accept = now + 1;
          rec.follow.expect_beat   = now + 3;
          directed_q[rec.follow_rq].push_front(rec.follow);
        end
      end
    end
  endfunction

  function automatic void observe_rd_done();
    for (int r = 0; r < NUM_RQ; r++) begin
      if (rd_done[r].valid === 1'b1) begin
        beat_rec rec;
        rec = null;
        foreach (exp_q[r][i]) begin
          if (exp_q[r][i].release_groups != '0 && !exp_q[r][i].rd_seen) begin
            rec = exp_q[r][i];
            break;
          end
        end
        if (rec == null) fail($sformatf("requester %0d reported a release nobody owes", r));
        if (rd_done[r].slot !== rec.req.slot || rd_done[r].release_groups !== rec.release_groups) begin
          fail($sformatf(
               "requester %0d release %h slot %0d, expected %h slot %0d",
               r,
               rd_done[r].release_groups,
               rd_done[r].slot,
               rec.release_groups,
               rec.req.slot
               ));
        end
        rec.rd_seen = 1;
        drop_locks(rec, LockRdDone);
      end else if (rd_done[r].valid !== 1'b0) begin
        fail($sformatf("requester %0d release valid unknown", r));
      end
    end
  endfunction

  function automatic void observe_beats(int now);
    for (int r = 0; r < NUM_RQ; r++) begin
      if (prev_stall[r]) begin
        if (opnd_valid[r] !== 1'b1 || opnd[r] !== prev_opnd[r]) begin
          fail($sformatf("requester %0d operand beat changed under backpressure", r));
        end
      end
      if (opnd_valid[r] === 1'b1 && opnd_ready[r]) begin
        beat_rec rec;
        if (exp_q[r].size() == 0) fail($sformatf("requester %0d delivered an unexpected beat", r));
        rec = exp_q[r].pop_front();
        if (opnd[r].slot !== rec.expected.slot || opnd[r].ctx !== rec.expected.ctx) begin
          fail($sformatf(
               "requester %0d beat slot/ctx %0d/%h, expected %0d/%h",
               r,
               opnd[r].slot,
               opnd[r].ctx,
               rec.expected.slot,
               rec.expected.ctx
               ));
        end
        for (int k = 0; k < NumOpnds; k++) begin
          if (beat_field(opnd[r], k) !== beat_field(rec.expected, k)) begin
            opnd_sel_t sel;
            sel = sel_of(rec.req, k);
            fail($sformatf(
                 "requester %0d operand %0d (group %0d read %0d eew %0d ratio %0d part %0d) got %h expected %h",
                 r,
                 k,
                 sel.group,
                 sel.read,
                 sel.eew,
                 sel.ratio,
                 sel.part,
                 beat_field(
                     opnd[r], k
                 ),
                 beat_field(
                     rec.expected, k
                 )
                 ));
          end
        end
        if (opnd[r].mask !== rec.expected.mask) begin
          fail($sformatf(
               "requester %0d mask at %0d got %h expected %h",
               r,
               rec.req.mask_base,
               opnd[r].mask,
               rec.expected.mask
               ));
        end
        if (rec.release_groups != '0 && !rec.rd_seen) begin
          fail($sformatf("requester %0d beat delivered before its release", r));
        end
        if (rec.expect_beat >= 0 && rec.expect_beat != now) begin
          fail($sformatf("requester %0d beat in cycle %0d, expected %0d", r, now, rec.expect_beat));
        end
        if (rec.expect_beat >= 0 && rec.expect_beat > rec.expect_accept + 2) n_conflict_beats++;
        drop_locks(rec, LockNone);
        slot_refs[rec.req.slot]--;
        n_beats++;
        last_beat_cycle = now;
      end else if (opnd_valid[r] !== 1'b0 && opnd_valid[r] !== 1'b1) begin
        fail($sformatf("requester %0d operand valid unknown", r));
      end
      prev_stall[r] = opnd_valid[r] === 1'b1 && !opnd_ready[r];
      prev_opnd[r]  = opnd[r];
    end
  endfunction

  function automatic void observe_accepts(int now);
    for (int r = 0; r < NUM_RQ; r++) begin
      beat_rec rec;
      if (!drv_valid[r]) continue;
      rec = drv_rec[r];
      if (rq_ready[r] !== 1'b1) begin
        if (rec.expect_accept >= 0 && rec.expect_accept <= now) begin
          fail($sformatf("requester %0d request not accepted in cycle %0d", r, now));
        end
        continue;
      end
      drv_valid[r] = 0;
      if (slot_flushed(flush_drv, int'(rec.req.slot))) begin
        drop_locks(rec, LockNone);
        slot_refs[rec.req.slot]--;
        continue;
      end
      if (rec.expect_accept >= 0 && rec.expect_accept != now) begin
        fail($sformatf(
             "requester %0d request accepted in cycle %0d, expected %0d", r, now, rec.expect_accept
             ));
      end
      expect_beat(r, rec);
      exp_q[r].push_back(rec);
    end
  endfunction

  function automatic void apply_flush();
    n_flushes++;
    for (int r = 0; r < NUM_RQ; r++) begin
      beat_rec keep[$];
      foreach (exp_q[r][i]) begin
        if (slot_flushed(flush_drv, int'(exp_q[r][i].req.slot))) begin
          n_flushed_beats++;
          drop_locks(exp_q[r][i], LockNone);
          slot_refs[exp_q[r][i].req.slot]--;
        end else begin
          keep.push_back(exp_q[r][i]);
        end
      end
      exp_q[r] = keep;
      keep = {};
      foreach (directed_q[r][i]) begin
        if (!slot_flushed(flush_drv, int'(directed_q[r][i].req.slot)))
          keep.push_back(directed_q[r][i]);
      end
      directed_q[r] = keep;
      if (drv_valid[r] && slot_flushed(flush_drv, int'(drv_rec[r].req.slot))) begin
        drop_locks(drv_rec[r], LockNone);
        slot_refs[drv_rec[r].req.slot]--;
        drv_valid[r] = 0;
      end
      if (prev_stall[r] && slot_flushed(flush_drv, int'(prev_opnd[r].slot))) prev_stall[r] = 0;
      if (inst_active[r] && slot_flushed(flush_drv, inst_slot[r])) begin
        inst_active[r] = 0;
        for (int k = 0; k < NumOpnds; k++) begin
          run_active[r][k] = 0;
          last_valid[r][k] = 0;
        end
      end
    end
  endfunction

  // Drive decisions for the next cycle

  function automatic void present(int r, beat_rec rec);
    place_locks(rec);
    slot_refs[rec.req.slot]++;
    drv_rec[r]   = rec;
    drv_valid[r] = 1;
  endfunction

  function automatic void generate_request(int r, int next, bit force_now);
    if (directed_q[r].size() != 0) begin
      if (directed_q[r][0].present_cycle <= next) present(r, directed_q[r].pop_front());
      return;
    end
    if (!gen_enable) return;
    if (!inst_active[r]) begin
      int free[$];
      if (!force_now && !chance(p_inst)) return;
      for (int s = 0; s < NUM_SLOTS; s++) if (!slot_busy(s)) free.push_back(s);
      if (free.size() == 0) return;
      inst_slot[r] = free[rnd(free.size())];
      slot_seq[inst_slot[r]] = ++age_counter;
      inst_active[r] = 1;
      inst_left[r] = 1 + rnd(12);
      for (int k = 0; k < NumOpnds; k++) run_active[r][k] = 0;
    end
    if (!force_now && !chance(p_req)) return;
    present(r, random_request(r));
    inst_left[r]--;
    if (inst_left[r] == 0) inst_active[r] = 0;
  endfunction

  function automatic void generate_write(int w, bit force_now);
    write_rec rec;
    int g;
    if (wdir_q[w].size() != 0) begin
      rec = wdir_q[w][0];
      if (write_lock[rec.req.group] || read_lock[rec.req.group] != 0) return;
      void'(wdir_q[w].pop_front());
    end else begin
      if (!gen_enable || (!force_now && !chance(p_write))) return;
      g = pick_write_group();
      if (g < 0) return;
      rec = new();
      rec.req = random_write(g);
    end
    write_lock[rec.req.group] = 1;
    wdrv_rec[w] = rec;
    wdrv_valid[w] = 1;
  endfunction

  function automatic void choose_flush(int next);
    int busy[$];
    int cut;
    flush_drv = '0;
    if (flush_at == next) begin
      flush_drv.valid = 1'b1;
      flush_drv.slots = flush_at_slots;
      flush_at = -1;
      return;
    end
    if (flush_gap > 0) begin
      flush_gap--;
      return;
    end
    if (!gen_enable || rnd(1000) >= p_flush_permille) return;
    for (int s = 0; s < NUM_SLOTS; s++) if (slot_busy(s)) busy.push_back(s);
    flush_drv.valid = 1'b1;
    flush_gap = 2 + rnd(6);
    if (busy.size() == 0) return;
    cut = busy[rnd(busy.size())];
    foreach (busy[i]) begin
      if (slot_seq[busy[i]] >= slot_seq[cut]) flush_drv.slots[busy[i]] = 1'b1;
    end
  endfunction

  function automatic void drive_next(int next, bit first_cycle);
    choose_flush(next);
    for (int r = 0; r < NUM_RQ; r++) begin
      if (!drv_valid[r]) generate_request(r, next, first_cycle);
      ready_drv[r] = !hold_ready[r] && chance(p_ready);
    end
    for (int w = 0; w < NUM_WP; w++) begin
      if (!wdrv_valid[w]) generate_write(w, first_cycle);
    end
    drive_pins();
  endfunction

  function automatic void drive_pins();
    for (int s = 0; s < NUM_SLOTS; s++) slot_seq_drv[s] = slot_seq[s];
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int j = 0; j < NUM_SLOTS; j++) begin
        slot_older[i][j] <= (i != j) && slot_seq[j] < slot_seq[i];
      end
    end
    flush <= flush_drv;
    for (int r = 0; r < NUM_RQ; r++) begin
      rq_valid[r] <= drv_valid[r];
      rq[r] <= drv_valid[r] ? drv_rec[r].req : op_req_t'($urandom());
      ready_base[r] <= ready_drv[r];
    end
    for (int w = 0; w < NUM_WP; w++) begin
      wr_valid[w] <= wdrv_valid[w];
      wr[w] <= wdrv_valid[w] ? wdrv_rec[w].req : wr_req_t'($urandom());
    end
  endfunction

  function automatic void check_reset_outputs();
    if (rq_ready !== '0 || opnd_valid !== '0 || wr_ready !== '0) begin
      fail("ready or valid high during reset");
    end
    for (int r = 0; r < NUM_RQ; r++) if (rd_done[r].valid !== 1'b0) fail("release during reset");
    for (int w = 0; w < NUM_WP; w++) if (wr_done[w].valid !== 1'b0) fail("wr_done during reset");
  endfunction

  // One step per clock edge
  always @(posedge clk) begin
    int now;
    bit first_cycle;
    now = cyc;
    cyc++;
    if (cyc > WatchdogCycles) fail("watchdog expired");
    if (verbose) begin
      for (int w = 0; w < NUM_WP; w++) begin
        if (wr_valid[w])
          $display(
              "%0d wp%0d valid ready %0d group %0d slot %0d kind %0d",
              now,
              w,
              wr_ready[w],
              wr[w].group,
              wr[w].slot,
              wr[w].kind
          );
      end
      for (int r = 0; r < NUM_RQ; r++) begin
        if (rq_valid[r])
          $display(
              "%0d rq%0d valid ready %0d slot %0d a %0d/%0d b %0d/%0d c %0d/%0d",
              now,
              r,
              rq_ready[r],
              rq[r].slot,
              rq[r].a.valid,
              rq[r].a.group,
              rq[r].b.valid,
              rq[r].b.group,
              rq[r].c.valid,
              rq[r].c.group
          );
        if (opnd_valid[r])
          $display("%0d opnd%0d ready %0d slot %0d", now, r, opnd_ready[r], opnd[r].slot);
      end
    end
    if (!rst_n) begin
      check_reset_outputs();
      since_reset = 0;
      drive_pins();
      if (reset_hold > 0) reset_hold--;
      if (reset_hold == 0) begin
        // An access waits in the first cycle after reset
        reset_drv_n <= 1'b1;
        drive_next(now + 1, gen_enable);
      end
    end else begin
      first_cycle = since_reset == 0;
      since_reset++;
      observe_writes(now, first_cycle);
      observe_rd_done();
      observe_beats(now);
      observe_accepts(now);
      if (flush_drv.valid) apply_flush();
      if (gen_enable && reset_permille != 0 && rnd(1000) < reset_permille) begin
        reset_request = 1 + rnd(3);
      end
      if (reset_request > 0) begin
        reset_drv_n <= 1'b0;
        reset_hold = reset_request;
        reset_request = 0;
        n_resets++;
        clear_state();
        drive_pins();
      end else begin
        drive_next(now + 1, 1'b0);
      end
    end
  end

  // Test sequences
  function automatic bit all_idle();
    for (int r = 0; r < NUM_RQ; r++) begin
      if (drv_valid[r] || exp_q[r].size() != 0 || directed_q[r].size() != 0) return 0;
      if (inst_active[r]) return 0;
    end
    for (int w = 0; w < NUM_WP; w++) begin
      if (wdrv_valid[w] || wdir_q[w].size() != 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_idle(int limit);
    int start;
    start = cyc;
    while (!all_idle() || !rst_n) begin
      @(posedge clk);
      if (cyc - start > limit) fail("traffic did not drain");
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic stop_traffic();
    gen_enable = 0;
    reset_request = 0;
    p_ready = 100;
    for (int r = 0; r < NUM_RQ; r++) inst_active[r] = 0;
    wait_idle(5000);
  endtask

  task automatic direct_write(int w, wr_req_t req);
    write_rec rec;
    rec = new();
    rec.req = req;
    wdir_q[w].push_back(rec);
  endtask

  // Fill every group so the model starts from known contents
  task automatic fill_register_file();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      wr_req_t w;
      w = '0;
      w.slot = SLOT_W'(rnd(NUM_SLOTS));
      w.group = GROUP_IDX_W'(g);
      w.kind = WR_FULL;
      w.be = '1;
      w.data = random_group_data();
      direct_write(g % NUM_WP, w);
    end
    wait_idle(2000);
  endtask

  // Reads every group and every mask window back against the model
  task automatic final_check();
    int start;
    start = n_beats;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      beat_rec rec;
      int r;
      r = pick_requester(3'b011);
      rec = new();
      rec.req.slot = SLOT_W'(rnd(NUM_SLOTS));
      rec.req.ctx = CTX_W'(g);
      rec.req.a = random_sel(g, 0);
      rec.req.b = random_sel(g, RowRatio[r][1]);
      rec.req.mask_valid = 1'b1;
      rec.req.mask_base = ELEM_IDX_W'(8 * g + 4 * rnd(2));
      rec.req.mask_last = 1'b1;
      directed_q[r].push_back(rec);
    end
    wait_idle(5000);
    if (n_beats - start != NUM_GROUPS) fail("final read-back lost beats");
  endtask

  // Expected completion of a batch of single requests under the age rule
  function automatic void plan_batch(beat_rec recs[$], int rqs[$], int offsets[$],
                                     ref int final_cycle[$]);
    int remaining[$];
    bit done[$];
    int left;
    final_cycle.delete();
    foreach (recs[i]) begin
      int per_bank[NUM_BANKS];
      logic [NUM_GROUPS-1:0] seen;
      seen = '0;
      per_bank = '{default: 0};
      for (int k = 0; k < NumOpnds; k++) begin
        opnd_sel_t sel;
        sel = sel_of(recs[i].req, k);
        if (sel.valid && sel.read && !seen[sel.group]) begin
          seen[sel.group] = 1'b1;
          per_bank[tb_bank(int'(sel.group))]++;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) remaining.push_back(per_bank[bank]);
      done.push_back(0);
      final_cycle.push_back(-1);
    end
    left = recs.size();
    for (int c = 0; left > 0; c++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        int winner;
        winner = -1;
        foreach (recs[i]) begin
          if (done[i] || offsets[i] > c || remaining[i*NUM_BANKS+bank] == 0) continue;
          if (winner < 0) winner = i;
          else if (slot_seq[recs[i].req.slot] < slot_seq[recs[winner].req.slot]) winner = i;
          else if (recs[i].req.slot == recs[winner].req.slot && rqs[i] < rqs[winner]) winner = i;
        end
        if (winner >= 0) remaining[winner*NUM_BANKS+bank]--;
      end
      foreach (recs[i]) begin
        int sum;
        if (done[i] || offsets[i] > c) continue;
        sum = 0;
        for (int bank = 0; bank < NUM_BANKS; bank++) sum += remaining[i*NUM_BANKS+bank];
        if (sum == 0) begin
          done[i] = 1;
          final_cycle[i] = c;
          left--;
        end
      end
      if (c > 100) fail("batch planner did not converge");
    end
  endfunction

  // Presents the batch and checks every beat cycle; hand values checked when given
  task automatic run_batch(beat_rec recs[$], int rqs[$], int offsets[$], int hand_beat[$]);
    int final_cycle[$];
    int base;
    int start;
    plan_batch(recs, rqs, offsets, final_cycle);
    foreach (hand_beat[i]) begin
      if (hand_beat[i] >= 0 && hand_beat[i] != final_cycle[i] + 2) begin
        fail($sformatf(
             "batch planner gives %0d for request %0d, hand value %0d",
             final_cycle[i] + 2,
             i,
             hand_beat[i]
             ));
      end
    end
    start = n_beats;
    base  = cyc + 3;
    foreach (recs[i]) begin
      recs[i].present_cycle = base + offsets[i];
      recs[i].expect_accept = base + offsets[i];
      recs[i].expect_beat   = base + final_cycle[i] + 2;
      directed_q[rqs[i]].push_back(recs[i]);
    end
    wait_idle(500);
    if (n_beats - start != recs.size()) fail("batch lost beats");
  endtask

  function automatic opnd_sel_t read_sel(int group);
    opnd_sel_t sel;
    sel = '0;
    sel.valid = 1'b1;
    sel.read = 1'b1;
    sel.group = GROUP_IDX_W'(group);
    sel.eew = SEW_64;
    return sel;
  endfunction

  function automatic int group_in_bank(int bank, int avoid);
    for (int tries = 0; tries < 1000; tries++) begin
      int g;
      g = rnd(NUM_GROUPS);
      if (tb_bank(g) == bank && g != avoid) return g;
    end
    return -1;
  endfunction

  function automatic beat_rec slot_request(int slot);
    beat_rec rec;
    rec = new();
    rec.req.slot = SLOT_W'(slot);
    rec.req.ctx = CTX_W'($urandom());
    return rec;
  endfunction

  function automatic void shuffle_ages();
    int order[$];
    for (int s = 0; s < NUM_SLOTS; s++) order.push_back(s);
    order.shuffle();
    for (int s = 0; s < NUM_SLOTS; s++) slot_seq[s] = ++age_counter + order[s] * 16;
  endfunction

  // Bank conflict patterns with hand-worked cycles, then random batches
  task automatic test_conflict();
    beat_rec recs[$];
    int rqs[$];
    int offsets[$];
    int hand[$];
    int bank;
    int g0;
    int g1;
    int g2;

    shuffle_ages();

    // Three operands in one bank take three reads
    bank = rnd(NUM_BANKS);
    g0   = group_in_bank(bank, -1);
    g1   = group_in_bank(bank, g0);
    do g2 = group_in_bank(bank, g1); while (g2 == g0);
    recs = {};
    rqs = {};
    offsets = {};
    hand = {};
    recs.push_back(slot_request(1));
    recs[0].req.a = read_sel(g0);
    recs[0].req.b = read_sel(g1);
    recs[0].req.c = read_sel(g2);
    rqs.push_back(pick_requester(3'b111));
    offsets.push_back(0);
    hand.push_back(4);
    run_batch(recs, rqs, offsets, hand);

    // Two operands of one group share a read
    recs = {};
    rqs = {};
    offsets = {};
    hand = {};
    recs.push_back(slot_request(2));
    recs[0].req.a = read_sel(g0);
    recs[0].req.b = read_sel(g0);
    recs[0].req.c = read_sel(group_in_bank((bank + 1) % NUM_BANKS, -1));
    rqs.push_back(pick_requester(3'b111));
    offsets.push_back(0);
    hand.push_back(2);
    run_batch(recs, rqs, offsets, hand);

    // All four banks busy at once, no conflict
    recs = {};
    rqs = {};
    offsets = {};
    hand = {};
    for (int b = 0; b < NUM_BANKS; b++) begin
      recs.push_back(slot_request(b));
      recs[b].req.a = read_sel(group_in_bank(b, -1));
      rqs.push_back(2 * b);
      offsets.push_back(0);
      hand.push_back(2);
    end
    run_batch(recs, rqs, offsets, hand);

    // Same-bank pair on two requesters, the older slot goes first
    slot_seq[3] = ++age_counter;
    slot_seq[6] = ++age_counter;
    recs = {};
    rqs = {};
    offsets = {};
    hand = {};
    recs.push_back(slot_request(6));
    recs[0].req.a = read_sel(g0);
    recs.push_back(slot_request(3));
    recs[1].req.a = read_sel(g1);
    rqs = {1, 5};
    offsets = {0, 0};
    hand = {3, 2};
    run_batch(recs, rqs, offsets, hand);

    // One slot on two requesters, the lower requester goes first
    recs = {};
    recs.push_back(slot_request(4));
    recs[0].req.a = read_sel(g0);
    recs.push_back(slot_request(4));
    recs[1].req.a = read_sel(g1);
    rqs = {8, 2};
    offsets = {0, 0};
    hand = {3, 2};
    run_batch(recs, rqs, offsets, hand);

    // An older request arriving late takes the bank from a younger one in the collector
    slot_seq[0] = ++age_counter;
    slot_seq[5] = ++age_counter;
    recs = {};
    recs.push_back(slot_request(5));
    recs[0].req.a = read_sel(g0);
    recs[0].req.b = read_sel(g1);
    recs[0].req.c = read_sel(g2);
    recs.push_back(slot_request(0));
    recs[1].req.a = read_sel(group_in_bank(bank, -1));
    rqs = {pick_requester(3'b111), 3};
    offsets = {0, 1};
    hand = {5, 3};
    run_batch(recs, rqs, offsets, hand);

    random_batches(300, 0);
  endtask

  // Random batches; narrow bank choice stresses the age order
  task automatic random_batches(int count, bit one_bank);
    for (int n = 0; n < count; n++) begin
      beat_rec recs[$];
      int rqs[$];
      int offsets[$];
      int hand[$];
      int order[$];
      int banks;
      int first_bank;
      shuffle_ages();
      banks = one_bank ? 1 : 1 + rnd(NUM_BANKS);
      first_bank = rnd(NUM_BANKS);
      for (int r = 0; r < NUM_RQ; r++) order.push_back(r);
      order.shuffle();
      for (int i = 0; i < 1 + rnd(NUM_RQ); i++) begin
        beat_rec rec;
        rec = slot_request(rnd(NUM_SLOTS));
        for (int k = 0; k < NumOpnds; k++) begin
          if (RowReads[order[i]][k] && chance(p_op)) begin
            int g;
            g = group_in_bank((first_bank + rnd(banks)) % NUM_BANKS, -1);
            set_sel(rec.req, k, random_sel(g, 0));
          end
        end
        if (RowMask[order[i]] && chance(p_mask)) begin
          rec.req.mask_valid = 1'b1;
          rec.req.mask_base  = ELEM_IDX_W'(random_mask_base());
        end
        recs.push_back(rec);
        rqs.push_back(order[i]);
        offsets.push_back(rnd(4));
      end
      run_batch(recs, rqs, offsets, hand);
    end
  endtask

  // A read presented the cycle after the write returns the new data
  task automatic test_latency();
    int start;
    for (int n = 0; n < 400; n++) begin
      write_rec rec;
      beat_rec follow;
      int g;
      int r;
      g = (n % 4 == 0) ? rnd(2) : rnd(NUM_GROUPS);
      r = pick_requester(3'b001);
      rec = new();
      rec.req = random_write(g);
      follow = slot_request(rnd(NUM_SLOTS));
      follow.req.a = random_sel(g, RowRatio[r][0]);
      if (RowMask[r] && (g < 2 || chance(30))) begin
        follow.req.mask_valid = 1'b1;
        follow.req.mask_base =
            ELEM_IDX_W'(g * GroupBits + 4 * rnd((GroupBits - MASK_STEP_W) / 4 + 1));
        follow.req.mask_last = chance(50);
      end
      rec.follow = follow;
      rec.follow_rq = r;
      start = n_beats;
      wdir_q[rnd(NUM_WP)].push_back(rec);
      wait_idle(200);
      if (n_beats - start != 1) fail("read after write lost");
    end
  endtask

  // One request per cycle on every requester, reads on distinct banks. Each
  // request must be accepted in the cycle it is presented and deliver its beat
  // two cycles later, which a queue too shallow for a registered rq_ready
  // cannot do.
  function automatic beat_rec stream_request(int r, ref bit [NUM_BANKS-1:0] taken,
                                             input bit sparse);
    beat_rec rec;
    rec = slot_request(rnd(NUM_SLOTS));
    for (int k = 0; k < NumOpnds; k++) begin
      int free[$];
      opnd_sel_t sel;
      if (!RowReads[r][k] || (sparse && chance(50))) continue;
      if (run_active[r][k] && chance(p_reuse)) begin
        sel = run_sel[r][k];
        sel.read = 1'b0;
        sel.part = sel.part + 1'b1;
        sel.last = chance(50);
        run_sel[r][k] = sel;
        if (4'(sel.part) + 4'd1 == (4'd1 << sel.ratio)) run_active[r][k] = 0;
        set_sel(rec.req, k, sel);
        continue;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) if (!taken[bank]) free.push_back(bank);
      if (free.size() == 0) continue;
      free.shuffle();
      taken[free[0]] = 1'b1;
      sel = random_sel(group_in_bank(free[0], -1), RowRatio[r][k]);
      run_active[r][k] = sel.ratio != 0;
      if (sel.ratio != 0) begin
        sel.part = '0;
        run_sel[r][k] = sel;
      end
      set_sel(rec.req, k, sel);
    end
    if (RowMask[r] && chance(50)) begin
      rec.req.mask_valid = 1'b1;
      rec.req.mask_base  = ELEM_IDX_W'(random_mask_base());
      rec.req.mask_last  = chance(20);
    end
    return rec;
  endfunction

  task automatic test_stream(int length);
    int start;
    int base;

    // Each requester alone
    for (int r = 0; r < NUM_RQ; r++) begin
      start = n_beats;
      base  = cyc + 3;
      for (int k = 0; k < NumOpnds; k++) begin
        run_active[r][k] = 0;
        last_valid[r][k] = 0;
      end
      for (int i = 0; i < length; i++) begin
        beat_rec rec;
        bit [NUM_BANKS-1:0] taken;
        taken = '0;
        rec = stream_request(r, taken, 0);
        rec.present_cycle = base + i;
        rec.expect_accept = base + i;
        rec.expect_beat = base + i + 2;
        directed_q[r].push_back(rec);
      end
      wait_idle(length + 100);
      if (n_beats - start != length) fail($sformatf("requester %0d lost beats in the stream", r));
    end

    // All requesters together, at most one read per bank per cycle
    start = n_beats;
    base  = cyc + 3;
    for (int i = 0; i < length; i++) begin
      bit [NUM_BANKS-1:0] taken;
      int order[$];
      taken = '0;
      for (int r = 0; r < NUM_RQ; r++) order.push_back(r);
      order.shuffle();
      foreach (order[j]) begin
        beat_rec rec;
        rec = stream_request(order[j], taken, 1);
        rec.present_cycle = base + i;
        rec.expect_accept = base + i;
        rec.expect_beat = base + i + 2;
        directed_q[order[j]].push_back(rec);
      end
    end
    wait_idle(length + 100);
    if (n_beats - start != NUM_RQ * length) fail("the joint stream lost beats");
  endtask

  // A requester whose unit holds its beat with a full queue bids on a pop
  // that does not come. Such bids must give way, so a younger requester on
  // the same bank still gets one beat per cycle, two cycles after each
  // request.
  task automatic test_stall(int rounds, int length);
    int readers[$];
    for (int r = 0; r < NUM_RQ; r++) if (RowReads[r][0]) readers.push_back(r);
    for (int n = 0; n < rounds; n++) begin
      int held;
      int other;
      int bank;
      int base;
      int start;
      readers.shuffle();
      held = readers[0];
      other = readers[1];
      bank = rnd(NUM_BANKS);
      slot_seq[1] = ++age_counter;
      slot_seq[2] = ++age_counter;
      hold_ready[held] = 1;
      start = n_beats;
      base = cyc + 3;
      for (int i = 0; i < 3; i++) begin
        beat_rec rec;
        rec = slot_request(1);
        rec.req.a = read_sel(group_in_bank(bank, -1));
        rec.present_cycle = base + i;
        directed_q[held].push_back(rec);
      end
      for (int i = 0; i < length; i++) begin
        beat_rec rec;
        rec = slot_request(2);
        rec.req.a = read_sel(group_in_bank(bank, -1));
        rec.present_cycle = base + 4 + i;
        rec.expect_accept = base + 4 + i;
        rec.expect_beat = base + 6 + i;
        directed_q[other].push_back(rec);
      end
      while (drv_valid[other] || directed_q[other].size() != 0 || exp_q[other].size() != 0) begin
        @(posedge clk);
        if (cyc - base > length + 100) fail("younger requester did not drain");
      end
      hold_ready[held] = 0;
      wait_idle(500);
      if (n_beats - start != length + 3) fail("stall round lost beats");
    end
  endtask

  // Register groups of LMUL lmul whose every group shares its bank with the
  // group at the same offset of the other
  function automatic void pick_conflict_pair(int lmul, output int b_reg, output int c_reg);
    int pairs[$];
    for (int b = 0; b < 32; b += lmul) begin
      for (int c = 0; c < 32; c += lmul) begin
        bit same;
        same = b != c;
        for (int j = 0; j < 2 * lmul; j++) if (tb_bank(2 * b + j) != tb_bank(2 * c + j)) same = 0;
        if (same) pairs.push_back(b * 32 + c);
      end
    end
    if (pairs.size() == 0) fail("no conflicting register pair");
    pairs.shuffle();
    b_reg = pairs[0] / 32;
    c_reg = pairs[0] % 32;
  endfunction

  // One FMA step: vs2 in b, the accumulator in c, now and then masked
  function automatic beat_rec fma_step(int slot, int group_b, int group_c);
    beat_rec rec;
    rec = slot_request(slot);
    rec.req.b = read_sel(group_b);
    rec.req.b.last = chance(50);
    rec.req.c = read_sel(group_c);
    rec.req.c.last = chance(50);
    if (chance(25)) begin
      rec.req.mask_valid = 1'b1;
      rec.req.mask_base  = ELEM_IDX_W'(random_mask_base());
      rec.req.mask_last  = chance(50);
    end
    return rec;
  endfunction

  // Queues the steps of an instruction on the FMA requester from a cycle
  // on, one per cycle, each with its expected acceptance and beat when
  // timed
  function automatic void queue_fma(int slot, int b_reg, int c_reg, int lmul, int first,
                                    int beat_offset, inout int index);
    for (int j = 0; j < 2 * lmul; j++) begin
      beat_rec rec;
      rec = fma_step(slot, 2 * b_reg + j, 2 * c_reg + j);
      rec.present_cycle = first + index;
      if (beat_offset >= 0) begin
        rec.expect_accept = first + index;
        rec.expect_beat   = first + index + beat_offset;
      end
      directed_q[FmaRq].push_back(rec);
      index++;
    end
  endfunction

  // vs2 and the accumulator in one bank at every step. The vs2 walker wins
  // the first two reads and then stays two groups ahead, so only the first
  // beat comes two cycles late and every later one follows a cycle apart,
  // also across repeats of the instruction.
  task automatic test_pair(int rounds);
    for (int n = 0; n < rounds; n++) begin
      int lmul;
      int b_reg;
      int c_reg;
      int repeats;
      int base;
      int index;
      int start;
      lmul = chance(50) ? 4 : 2;
      pick_conflict_pair(lmul, b_reg, c_reg);
      repeats = 1 + rnd(3);
      base = cyc + 3;
      index = 0;
      start = n_beats;
      for (int k = 0; k < repeats; k++) begin
        slot_seq[k] = ++age_counter;
        queue_fma(k, b_reg, c_reg, lmul, base, 4, index);
      end
      wait_idle(200);
      if (n_beats - start != index) fail("conflicting pair lost beats");
    end
  endtask

  // The register-blocked vfmacc.vf kernel at LMUL 4: six accumulators take
  // turns on two vs2 sources, all eight register groups in use. Two runs of
  // different length cancel the start and drain, and the rate is counted in
  // beats per cycle against one.
  task automatic test_kernel(int allocations);
    for (int n = 0; n < allocations; n++) begin
      int regs[$];
      int sources[2];
      int accumulators[6];
      int counts[2];
      int span[2];
      real rate;
      for (int r = 0; r < 32; r += 4) regs.push_back(r);
      regs.shuffle();
      if (n == 0) regs = {0, 4, 8, 12, 16, 20, 24, 28};
      sources = '{regs[0], regs[1]};
      foreach (accumulators[a]) accumulators[a] = regs[2+a];
      counts = '{48, 240};
      foreach (counts[c]) begin
        int base;
        int index;
        int start;
        base  = cyc + 3;
        index = 0;
        start = n_beats;
        for (int k = 0; k < counts[c]; k++) begin
          int slot;
          slot = k % NUM_SLOTS;
          slot_seq[slot] = ++age_counter;
          queue_fma(slot, sources[(k/6)%2], accumulators[k%6], 4, base, -1, index);
        end
        wait_idle(counts[c] * 40);
        if (n_beats - start != index) fail("kernel lost beats");
        span[c] = last_beat_cycle - base;
      end
      rate = 100.0 * real'((counts[1] - counts[0]) * 8) / real'(span[1] - span[0]);
      $display(
          "vrf kernel sources v%0d v%0d accumulators v%0d v%0d v%0d v%0d v%0d v%0d: %0.1f percent",
          sources[0], sources[1], accumulators[0], accumulators[1], accumulators[2],
          accumulators[3], accumulators[4], accumulators[5], rate);
      if (rate < 90.0)
        fail($sformatf("kernel at %0.1f percent of one beat per cycle, target 90", rate));
    end
  endtask

  // vs2 and an accumulator of LMUL lmul meet in a bank at some offset
  function automatic bit banks_meet(int b_reg, int c_reg, int lmul);
    for (int j = 0; j < 2 * lmul; j++) if (tb_bank(2 * b_reg + j) == tb_bank(2 * c_reg + j)) return 1;
    return 0;
  endfunction

  // The kernel on one vs2/accumulator pairing: vs2 stays in one register
  // group and goes into the paired accumulator on every fourth instruction
  // and into three fillers that share no bank with vs2 in between. Every
  // pairing of the conflict table is run each way round, and the rate is
  // timed as in the kernel test.
  task automatic test_pairs(int lmul);
    string missed;
    missed = "";
    for (int b_reg = 0; b_reg < 32; b_reg += lmul) begin
      for (int c_reg = 0; c_reg < 32; c_reg += lmul) begin
        int fillers[$];
        int counts[2];
        int span[2];
        real rate;
        bit listed;
        listed = b_reg != c_reg;
        for (int j = 0; j < 2 * lmul; j++) if (tb_bank(2 * b_reg + j) != tb_bank(2 * c_reg + j)) listed = 0;
        if (!listed) continue;
        for (int k = 1; k < 32 / lmul && fillers.size() < 3; k++) begin
          int candidate;
          candidate = (c_reg + k * lmul) % 32;
          if (candidate != b_reg && !banks_meet(b_reg, candidate, lmul)) fillers.push_back(candidate);
        end
        if (fillers.size() < 3) fail("too few fillers");
        counts = '{48, 240};
        foreach (counts[c]) begin
          int base;
          int index;
          int start;
          base  = cyc + 3;
          index = 0;
          start = n_beats;
          for (int k = 0; k < counts[c]; k++) begin
            int slot;
            slot = k % NUM_SLOTS;
            slot_seq[slot] = ++age_counter;
            queue_fma(slot, b_reg, k % 4 == 0 ? c_reg : fillers[k%4-1], lmul, base, -1, index);
          end
          wait_idle(counts[c] * 40);
          if (n_beats - start != index) fail("pairing kernel lost beats");
          span[c] = last_beat_cycle - base;
        end
        rate = 100.0 * real'((counts[1] - counts[0]) * 2 * lmul) / real'(span[1] - span[0]);
        $display("vrf pairs LMUL %0d vs2 v%0d accumulator v%0d fillers v%0d v%0d v%0d: %0.1f percent",
                 lmul, b_reg, c_reg, fillers[0], fillers[1], fillers[2], rate);
        if (rate < 90.0) missed = {missed, $sformatf(" v%0d/v%0d %0.1f", b_reg, c_reg, rate)};
      end
    end
    if (missed != "")
      fail({"pairings under 90 percent of one beat per cycle (vs2/accumulator percent):", missed});
  endtask

  // A held FMA beat keeps its vs2 group in the queue while a younger request
  // for the same group arrives. In half of the rounds the group is written
  // in between, after the older request has released it, and the younger
  // one must see the new data instead of a copy of the held entry.
  task automatic test_copy_stale(int rounds);
    for (int n = 0; n < rounds; n++) begin
      beat_rec older;
      beat_rec younger;
      int group_b;
      int start;
      bit rewrite;
      // Clear of v0, whose groups the mask windows lock
      group_b = 2 + rnd(NUM_GROUPS - 2);
      rewrite = n % 2 == 0;
      slot_seq[1] = ++age_counter;
      slot_seq[2] = ++age_counter;
      start = n_beats;
      hold_ready[FmaRq] = 1;
      older = fma_step(1, group_b, group_in_bank((tb_bank(group_b) + 1) % NUM_BANKS, -1));
      older.req.b.last = 1'b1;
      older.present_cycle = cyc + 2;
      directed_q[FmaRq].push_back(older);
      repeat (8 + rnd(4)) @(posedge clk);
      if (read_lock[group_b] != 0) fail("older request kept its vs2 group locked");
      if (rewrite) begin
        direct_write(rnd(NUM_WP), random_write(group_b));
        repeat (2) @(posedge clk);
        while (write_lock[group_b]) @(posedge clk);
      end
      younger = fma_step(2, group_b, group_in_bank((tb_bank(group_b) + 2) % NUM_BANKS, -1));
      younger.present_cycle = cyc + 1 + rnd(3);
      directed_q[FmaRq].push_back(younger);
      repeat (6 + rnd(4)) @(posedge clk);
      hold_ready[FmaRq] = 0;
      wait_idle(200);
      if (n_beats - start != 2) fail("copy round lost beats");
    end
  endtask

  // The head waits for a read that an older requester keeps taking, while
  // the next requests of the same requester are accepted and their vs2
  // reads are made. Their accumulator reads share a bank with those vs2
  // reads, so the beats follow a cycle apart after the wait only when vs2
  // was read ahead.
  task automatic test_ahead(int rounds);
    int readers[$];
    for (int r = 0; r < NUM_RQ; r++) if (RowReads[r][0] && r != FmaRq) readers.push_back(r);
    for (int n = 0; n < rounds; n++) begin
      int older;
      int wait_len;
      int bank_wait;
      int bank_other;
      int bank_first;
      int base;
      int start;
      int free[$];
      older = readers[rnd(readers.size())];
      wait_len = 4 + rnd(6);
      for (int b = 0; b < NUM_BANKS; b++) free.push_back(b);
      free.shuffle();
      bank_wait = free[0];
      bank_other = free[1];
      bank_first = free[2];
      slot_seq[1] = ++age_counter;
      slot_seq[2] = ++age_counter;
      start = n_beats;
      base = cyc + 3;
      for (int i = 0; i < wait_len; i++) begin
        beat_rec rec;
        rec = slot_request(1);
        rec.req.a = read_sel(group_in_bank(bank_wait, -1));
        rec.present_cycle = base + i;
        rec.expect_accept = base + i;
        rec.expect_beat = base + i + 2;
        directed_q[older].push_back(rec);
      end
      for (int i = 0; i < 4; i++) begin
        beat_rec rec;
        int group_b;
        int group_c;
        group_b = group_in_bank(i == 0 ? bank_first : bank_other, -1);
        group_c = group_in_bank(i == 0 ? bank_wait : bank_other, group_b);
        rec = fma_step(2, group_b, group_c);
        rec.present_cycle = base + i;
        rec.expect_accept = base + i;
        rec.expect_beat = base + wait_len + 2 + i;
        directed_q[FmaRq].push_back(rec);
      end
      wait_idle(200);
      if (n_beats - start != wait_len + 4) fail("read-ahead round lost beats");
    end
  endtask

  // A flush of the younger instructions while vs2 has read ahead into them,
  // at every cycle of the stream. The older instruction keeps its timing,
  // no flushed beat is delivered, and the requester then starts afresh.
  task automatic test_flush_ahead(int rounds);
    for (int n = 0; n < rounds; n++) begin
      int b_reg;
      int c_reg;
      int base;
      int index;
      int start;
      pick_conflict_pair(4, b_reg, c_reg);
      for (int k = 0; k < 3; k++) slot_seq[k] = ++age_counter;
      base  = cyc + 3;
      index = 0;
      start = n_beats;
      queue_fma(0, b_reg, c_reg, 4, base, 4, index);
      queue_fma(1, b_reg, c_reg, 4, base, -1, index);
      queue_fma(2, b_reg, c_reg, 4, base, -1, index);
      flush_at = base + 1 + n % 18;
      flush_at_slots = 8'b0000_0110;
      wait_idle(200);
      if (n_beats - start < 8) fail("flush removed beats of the older instruction");

      // A fresh stream after the flush
      slot_seq[3] = ++age_counter;
      base = cyc + 3;
      index = 0;
      start = n_beats;
      queue_fma(3, b_reg, c_reg, 4, base, 4, index);
      wait_idle(200);
      if (n_beats - start != index) fail("stream after the flush lost beats");
    end
  endtask

  // The FMA's unit holds its beat while vs2 has read ahead. Once its queues
  // are full every bid it makes counts on a pop, so a younger requester
  // reading any bank still gets one beat per cycle. Released, the held
  // requester delivers the rest in order.
  task automatic test_stall_ahead(int rounds, int length);
    int readers[$];
    for (int r = 0; r < NUM_RQ; r++) if (RowReads[r][0] && r != FmaRq) readers.push_back(r);
    for (int n = 0; n < rounds; n++) begin
      int other;
      int b_reg;
      int c_reg;
      int base;
      int index;
      int start;
      int hold_from;
      other = readers[rnd(readers.size())];
      pick_conflict_pair(4, b_reg, c_reg);
      slot_seq[1] = ++age_counter;
      slot_seq[2] = ++age_counter;
      slot_seq[3] = ++age_counter;
      base = cyc + 3;
      index = 0;
      start = n_beats;
      queue_fma(1, b_reg, c_reg, 4, base, -1, index);
      queue_fma(2, b_reg, c_reg, 4, base, -1, index);
      hold_from = base + 3 + rnd(8);
      while (cyc < hold_from) @(posedge clk);
      hold_ready[FmaRq] = 1;
      repeat (8) @(posedge clk);
      if (prev_stall[FmaRq] != 1) fail("held FMA requester shows no beat");
      for (int i = 0; i < length; i++) begin
        beat_rec rec;
        rec = slot_request(3);
        rec.req.a = read_sel(group_in_bank(rnd(NUM_BANKS), -1));
        rec.present_cycle = cyc + 3 + i;
        rec.expect_accept = cyc + 3 + i;
        rec.expect_beat = cyc + 5 + i;
        directed_q[other].push_back(rec);
      end
      while (drv_valid[other] || directed_q[other].size() != 0 || exp_q[other].size() != 0) begin
        @(posedge clk);
        if (cyc - base > length + 200) fail("younger requester did not drain");
      end
      hold_ready[FmaRq] = 0;
      wait_idle(500);
      if (n_beats - start != index + length) fail("stalled read-ahead round lost beats");
    end
  endtask

  task automatic run_random(int cycles);
    int start;
    start = n_beats;
    gen_enable = 1;
    repeat (cycles) @(posedge clk);
    stop_traffic();
    if (n_beats - start < cycles / 8) fail("random traffic made too little progress");
  endtask

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    cyc = 0;
    last_beat_cycle = 0;
    age_counter = 0;
    for (int s = 0; s < NUM_SLOTS; s++) slot_seq[s] = ++age_counter;
    clear_state();
    reset_hold = 3;

    wait_idle(100);
    fill_register_file();

    case (test)
      "random": begin
        run_random(20000);
      end
      "spread": begin
        p_spread = 80;
        p_op = 80;
        run_random(15000);
      end
      "narrow_mask": begin
        p_narrow = 45;
        p_mask_write = 45;
        p_mask = 70;
        run_random(15000);
      end
      "backpressure": begin
        p_ready = 15;
        ready_waits_valid = seed[0];
        p_req = 90;
        run_random(15000);
      end
      "flush": begin
        p_flush_permille = 40;
        p_ready = 50;
        ready_waits_valid = 1;
        run_random(20000);
      end
      "reset": begin
        reset_permille = 2;
        run_random(20000);
      end
      "conflict": begin
        p_ready = 100;
        test_conflict();
        bank_set = 4'b0011;
        run_random(8000);
      end
      "age": begin
        p_ready = 100;
        p_op = 80;
        random_batches(400, 1);
      end
      "latency": begin
        p_ready = 100;
        test_latency();
      end
      "stall": begin
        p_ready = 100;
        test_stall(100, 12);
      end
      "stream": begin
        p_ready  = 100;
        p_spread = 50;
        test_stream(64);
      end
      "pair": begin
        p_ready = 100;
        test_pair(100);
      end
      "kernel": begin
        p_ready = 100;
        test_kernel(8);
      end
      "pairs_m4": begin
        p_ready = 100;
        test_pairs(4);
      end
      "pairs_m2": begin
        p_ready = 100;
        test_pairs(2);
      end
      "pairs_m1": begin
        p_ready = 100;
        test_pairs(1);
      end
      "copy_stale": begin
        p_ready = 100;
        test_copy_stale(200);
      end
      "ahead": begin
        p_ready = 100;
        test_ahead(100);
      end
      "flush_ahead": begin
        p_ready = 100;
        test_flush_ahead(72);
      end
      "stall_ahead": begin
        p_ready = 100;
        test_stall_ahead(60, 12);
      end
      default: fail({"unknown test ", test});
    endcase

    stop_traffic();
    bank_set = '1;
    final_check();
    $display("vrf %s seed %0d: %0d beats, %0d spread operands, %0d beats after a conflict", test,
             seed, n_beats, n_spread, n_conflict_beats);
    $display("vrf %s seed %0d: %0d writes, %0d flushes dropping %0d accepted requests, %0d resets",
             test, seed, n_writes, n_flushes, n_flushed_beats, n_resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
