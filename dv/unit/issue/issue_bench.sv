// mvu_issue with a stub sequencer, drivers, a response monitor and the tests
module issue_bench
  import mvu_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Instructions used by the directed tests
  localparam logic [31:0] VsetvliE32 = 32'h0d057657;  // vsetvli a2,a0,e32,m1,ta,ma
  localparam logic [31:0] VaddVv = 32'h022180d7;  // vadd.vv v1,v2,v3
  localparam logic [31:0] Vle32 = 32'h02056207;  // vle32.v v4,(a0)
  localparam logic [31:0] Vse32 = 32'h02056227;  // vse32.v v4,(a0)
  localparam logic [31:0] VsaddVv = 32'h866382d7;  // vsadd.vv v5,v6,v7
  localparam logic [31:0] CsrwiVxsat0 = 32'h00905073;  // csrwi vxsat,0
  localparam logic [31:0] CsrrVxsat = 32'h00902673;  // csrr a2,vxsat
  localparam logic [31:0] CsrwVcsr = 32'h00f51073;  // csrw vcsr,a0
  localparam logic [31:0] CsrrVcsr = 32'h00f02673;  // csrr a2,vcsr
  localparam logic [31:0] CsrrVstart = 32'h00802673;  // csrr a2,vstart
  localparam logic [31:0] CsrrVl = 32'hc2002673;  // csrr a2,vl
  localparam logic [31:0] Vle32ff = 32'h03056407;  // vle32ff.v v8,(a0)
  localparam logic [31:0] Illegal = 32'hffffffff;
  localparam int unsigned CsrwVstart = 32'h00829073;  // csrw vstart,t0
  localparam int unsigned Vsetvl = 32'h803170d7;  // vsetvl ra,sp,gp

  // Device under test
  logic issue_valid, issue_ready;
  issue_req_t issue_req;
  logic kill, kill_done;
  logic resp_valid, resp_ready;
  resp_t resp;
  logic disp_valid, disp_ready;
  uop_t disp_uop;
  logic [SLOT_W-1:0] disp_slot;
  slot_info_t slot_info[NUM_SLOTS];
  commit_ptr_t commit_ptr;
  logic retire_valid;
  logic [SLOT_W-1:0] retire_slot;
  logic lsu_kill_busy;
  logic mem_idle;

  mvu_issue dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .issue_valid_i  (issue_valid),
      .issue_ready_o  (issue_ready),
      .issue_i        (issue_req),
      .kill_i         (kill),
      .kill_done_o    (kill_done),
      .resp_valid_o   (resp_valid),
      .resp_ready_i   (resp_ready),
      .resp_o         (resp),
      .disp_valid_o   (disp_valid),
      .disp_ready_i   (disp_ready),
      .disp_uop_o     (disp_uop),
      .disp_slot_i    (disp_slot),
      .slot_info_i    (slot_info),
      .commit_ptr_i   (commit_ptr),
      .retire_valid_o (retire_valid),
      .retire_slot_o  (retire_slot),
      .lsu_kill_busy_i(lsu_kill_busy),
      .mem_idle_o     (mem_idle)
  );

  // Failure reporting
  int errors;

  function automatic void fail(input string message);
    if (errors == 0) $display("TEST FAILED: %s", message);
    errors++;
  endfunction

  // What the design and the stub are waiting on, printed when a wait times out
  function automatic void dump_state();
    $display("  cycle %0d: queue %0d, decode %0d, dispatch register %0d, ready %0d", cycle,
             dut.iq_count, dut.d2_valid_q, dut.s3_valid_q, issue_ready);
    $display("  holds: illegal %0d fault %0d ff %0d retire-wait %0d, killing %0d flush %0d",
             dut.hold_illegal_q, dut.hold_fault_q, dut.ff_wait_q,
             dut.d1_waits_retire && !dut.pipe_empty, dut.killing_q, dut.kill_q);
    $display("  dispatch valid %0d ready %0d, response valid %0d ready %0d, lsu busy %0d",
             disp_valid, disp_ready, resp_valid, resp_ready, lsu_kill_busy);
    $display("  retire table %0d entries, head kind %0d slot %0d blocked %0d", dut.u_retire.count,
             dut.u_retire.head.kind, dut.u_retire.head.slot, dut.u_retire.block_q);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (s_valid[slot]) begin
        $display(
            "  stub slot %0d: mem %0d retired %0d complete %0d prepass %0d fault %0d moved %0d",
            slot, s_mem[slot], s_retired[slot], s_complete[slot], s_pp_done[slot], s_fault[slot],
            s_moved[slot]);
      end
    end
    $display("  pointer valid %0d slot %0d committed %0d, %0d responses owed", commit_ptr.valid,
             commit_ptr.slot, commit_ptr.committed, issued.size());
  endfunction

  // Stub sequencer. Each dispatched uop takes the next scripted behaviour, or
  // a default one when none is queued.
  typedef struct {
    int              complete_delay;
    int              prepass_delay;
    int              moved_delay;
    pp_kind_e        pp_kind;
    cause_e          cause;
    logic [XLEN-1:0] tval;
    int              elem;
    logic            vxsat;
    logic [4:0]      fflags;
    logic [XLEN-1:0] scalar;
  } behavior_t;

  behavior_t behaviors[$];
  int unsigned dispatch_percent = 100;
  int unsigned ready_percent = 100;
  bit disp_gate;
  int cycle;

  // The design registers kill_i and flushes in the next cycle, and so does the stub
  logic kill_q;

  logic s_valid[NUM_SLOTS], s_mem[NUM_SLOTS], s_retired[NUM_SLOTS], s_moved[NUM_SLOTS];
  logic s_complete[NUM_SLOTS], s_pp_done[NUM_SLOTS], s_fault[NUM_SLOTS], s_trim[NUM_SLOTS];
  int s_age[NUM_SLOTS], s_complete_at[NUM_SLOTS], s_pp_at[NUM_SLOTS], s_moved_at[NUM_SLOTS];
  behavior_t s_behavior[NUM_SLOTS];
  int dispatch_count;
  uop_t uops[$];

  function automatic behavior_t default_behavior();
    behavior_t b;
    b.complete_delay = 1 + int'($urandom_range(4));
    b.prepass_delay = 1 + int'($urandom_range(5));
    b.moved_delay = -1;
    b.pp_kind = PP_CLEAR;
    b.cause = CAUSE_LD_PAGE;
    b.tval = '0;
    b.elem = 0;
    b.vxsat = 1'b0;
    b.fflags = '0;
    b.scalar = '0;
    return b;
  endfunction

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_info[slot] = '0;
      slot_info[slot].valid = s_valid[slot];
      slot_info[slot].complete = s_complete[slot];
      slot_info[slot].prepass_done = s_pp_done[slot];
      slot_info[slot].fault = s_fault[slot];
      slot_info[slot].trim = s_trim[slot];
      slot_info[slot].cause = s_behavior[slot].cause;
      slot_info[slot].tval = s_behavior[slot].tval;
      slot_info[slot].elem = ELEM_IDX_W'(s_behavior[slot].elem);
      slot_info[slot].fflags = s_behavior[slot].fflags;
      slot_info[slot].vxsat = s_behavior[slot].vxsat;
      slot_info[slot].scalar = s_behavior[slot].scalar;
    end
  end

  // Commit pointer: oldest memory slot whose pre-pass has not cleared
  int pointer_age;
  always_comb begin
    commit_ptr  = '0;
    pointer_age = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (s_valid[slot] && s_mem[slot] && (!s_pp_done[slot] || s_fault[slot]) &&
          (!commit_ptr.valid || s_age[slot] < pointer_age)) begin
        commit_ptr.valid = 1'b1;
        commit_ptr.slot = SLOT_W'(slot);
        commit_ptr.committed = s_moved[slot] || s_fault[slot];
        pointer_age = s_age[slot];
      end
    end
  end

  // The sequencer's ready does not look at the uop, and a compute uop is taken
  // only while the commit pointer is clear
  logic free_found, any_fault, disp_fire;
  always_comb begin
    free_found = 1'b0;
    disp_slot = '0;
    any_fault = 1'b0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (!s_valid[slot]) begin
        free_found = 1'b1;
        disp_slot  = SLOT_W'(slot);
      end
      if (s_valid[slot] && s_fault[slot]) any_fault = 1'b1;
    end
    disp_ready = disp_gate && free_found && !any_fault;
    disp_fire = disp_valid && disp_ready && (disp_uop.unit == UNIT_LSU || !commit_ptr.valid);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        s_valid[slot] <= 1'b0;
        s_mem[slot] <= 1'b0;
        s_retired[slot] <= 1'b0;
        s_moved[slot] <= 1'b0;
        s_complete[slot] <= 1'b0;
        s_pp_done[slot] <= 1'b0;
        s_fault[slot] <= 1'b0;
        s_trim[slot] <= 1'b0;
        s_behavior[slot] <= default_behavior();
        s_age[slot] <= 0;
      end
      cycle  <= 0;
      kill_q <= 1'b0;
    end else begin
      cycle  <= cycle + 1;
      kill_q <= kill;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (s_valid[slot]) begin
          if (s_mem[slot] && !s_pp_done[slot] && cycle >= s_pp_at[slot]) begin
            s_pp_done[slot] <= 1'b1;
            s_fault[slot] <= s_behavior[slot].pp_kind == PP_FAULT;
            s_trim[slot] <= s_behavior[slot].pp_kind == PP_TRIM;
          end
          if (s_mem[slot] && s_behavior[slot].moved_delay >= 0 && cycle >= s_moved_at[slot]) begin
            s_moved[slot] <= 1'b1;
          end
          if (cycle >= s_complete_at[slot] && (!s_mem[slot] || s_pp_done[slot])) begin
            s_complete[slot] <= 1'b1;
          end
          if (s_retired[slot] && s_complete[slot]) s_valid[slot] <= 1'b0;
        end
      end

      if (retire_valid) begin
        if (!s_valid[retire_slot] || s_retired[retire_slot]) fail("retire of a free slot");
        s_retired[retire_slot] <= 1'b1;
      end

      // Kill: flush from the registered state in the cycle after kill_i, as mvu_seq does
      if (kill_q) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (s_valid[slot] && commit_ptr.valid && (s_age[slot] > pointer_age ||
              (SLOT_W'(slot) == commit_ptr.slot && !commit_ptr.committed))) begin
            s_valid[slot] <= 1'b0;
          end
        end
        behaviors.delete();
      end else if (disp_fire) begin
        behavior_t b;
        b = (behaviors.size() != 0) ? behaviors.pop_front() : default_behavior();
        s_valid[disp_slot] <= 1'b1;
        s_mem[disp_slot] <= disp_uop.unit == UNIT_LSU;
        s_retired[disp_slot] <= 1'b0;
        s_moved[disp_slot] <= 1'b0;
        s_complete[disp_slot] <= 1'b0;
        s_pp_done[disp_slot] <= 1'b0;
        s_fault[disp_slot] <= 1'b0;
        s_trim[disp_slot] <= 1'b0;
        s_behavior[disp_slot] <= b;
        s_age[disp_slot] <= dispatch_count;
        s_pp_at[disp_slot] <= cycle + b.prepass_delay;
        s_moved_at[disp_slot] <= cycle + b.moved_delay;
        s_complete_at[disp_slot] <= cycle + b.complete_delay +
            ((disp_uop.unit == UNIT_LSU) ? b.prepass_delay : 0);
        dispatch_count <= dispatch_count + 1;
        uops.push_back(disp_uop);
      end
      if (disp_fire && kill_q) fail("dispatch in the flush cycle");
    end
  end

  // Response monitor: responses must come in issue order, one each
  typedef struct {
    logic [TAG_W-1:0] tag;
    resp_t resp;
  } logged_t;

  logic [TAG_W-1:0] issued[$];
  logged_t responses[$];
  int kill_dones;

  bit debug;
  initial debug = $test$plusargs("debug");

  always @(posedge clk) begin
    if (rst_n && debug) begin
      if (issue_valid && issue_ready)
        $display(
            "%0d issue tag %0d insn %08h kill %0d", cycle, issue_req.tag, issue_req.insn, kill
        );
      if (resp_valid && resp_ready)
        $display("%0d resp tag %0d trap %0d", cycle, resp.tag, resp.trap);
      if (disp_fire) $display("%0d disp slot %0d unit %0d", cycle, disp_slot, disp_uop.unit);
      if (kill)
        $display(
            "%0d kill ptr v%0d s%0d c%0d",
            cycle,
            commit_ptr.valid,
            commit_ptr.slot,
            commit_ptr.committed
        );
      if (kill_q) $display("%0d flush", cycle);
      if (kill_done) $display("%0d kill done", cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (resp_valid && resp_ready) begin
        if (issued.size() == 0) begin
          fail($sformatf("response tag %0d with nothing outstanding", resp.tag));
        end else if (issued[0] != resp.tag) begin
          fail($sformatf("response tag %0d, expected %0d", resp.tag, issued[0]));
        end else begin
          void'(issued.pop_front());
        end
        responses.push_back('{tag: resp.tag, resp: resp});
      end
      if (issue_valid && issue_ready && !kill) issued.push_back(issue_req.tag);
      if (kill_done) begin
        issued.delete();
        kill_dones++;
      end
    end
  end

  // Drivers work at the falling edge; the design samples at the rising edge
  logic [TAG_W-1:0] next_tag;

  initial begin
    issue_valid = 1'b0;
    issue_req = '0;
    kill = 1'b0;
    resp_ready = 1'b1;
    disp_gate = 1'b1;
    lsu_kill_busy = 1'b0;
    next_tag = '0;
    errors = 0;
    kill_dones = 0;
    dispatch_count = 0;
  end

  always @(negedge clk) begin
    disp_gate  <= ($urandom_range(99) < dispatch_percent);
    resp_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic issue(input logic [31:0] insn, input logic [XLEN-1:0] rs1,
                       input logic [XLEN-1:0] rs2, input logic [2:0] frm,
                       output logic [TAG_W-1:0] tag);
    int waited;
    @(negedge clk);
    issue_valid = 1'b1;
    issue_req = '{insn: insn, rs1: rs1, rs2: rs2, frm: frm, tag: next_tag};
    tag = next_tag;
    next_tag++;
    waited = 0;
    #1;
    while (!issue_ready) begin
      @(negedge clk);
      #1;
      if (++waited > 2000) begin
        fail("issue port stuck");
        dump_state();
        break;
      end
    end
    @(negedge clk);
    issue_valid = 1'b0;
  endtask

  task automatic wait_response(input logic [TAG_W-1:0] tag, output resp_t found);
    int waited;
    waited = 0;
    forever begin
      for (int index = 0; index < responses.size(); index++) begin
        if (responses[index].tag == tag) begin
          found = responses[index].resp;
          responses.delete(index);
          return;
        end
      end
      @(negedge clk);
      if (++waited > 3000) begin
        fail($sformatf("no response for tag %0d", tag));
        dump_state();
        found = '0;
        return;
      end
    end
  endtask

  function automatic logic responded(input logic [TAG_W-1:0] tag);
    foreach (responses[index]) if (responses[index].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  task automatic pulse_kill();
    @(negedge clk);
    kill = 1'b1;
    @(negedge clk);
    kill = 1'b0;
  endtask

  task automatic wait_kill_done();
    int start;
    start = kill_dones;
    for (int waited = 0; kill_dones == start; waited++) begin
      @(negedge clk);
      if (waited > 3000) begin
        fail("no kill done");
        dump_state();
        return;
      end
    end
  endtask

  task automatic run_and_check(input logic [31:0] insn, input logic [XLEN-1:0] rs1,
                               input logic [XLEN-1:0] rs2, input logic trap_expected,
                               output resp_t r);
    logic [TAG_W-1:0] tag;
    issue(insn, rs1, rs2, 3'd0, tag);
    wait_response(tag, r);
    if (r.trap != trap_expected) fail($sformatf("insn %08h trap %0d", insn, r.trap));
  endtask

  task automatic set_vtype(input logic [XLEN-1:0] vtype, input logic [XLEN-1:0] avl);
    resp_t r;
    run_and_check(Vsetvl, avl, vtype, 1'b0, r);
  endtask

  // Decode table
  typedef struct {
    string asm_text;
    logic [31:0] insn;
    logic [XLEN-1:0] vtype;
    logic [XLEN-1:0] avl;
    logic [VL_W-1:0] setup_vl;
    logic [VSTART_W-1:0] vstart;
    logic [2:0] frm;
    logic [XLEN-1:0] rs1;
    logic [XLEN-1:0] rs2;
    logic legal;
    logic [4:0] checks;
    logic [XLEN-1:0] scalar;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] evl;
    logic [XLEN-1:0] uop_scalar;
    logic [NUM_GROUPS-1:0] rd_groups;
    logic [NUM_GROUPS-1:0] wr_groups;
  } case_t;

  case_t cases[$];
  int uops_checked;

  // The table is read at run time from the repository root
  function automatic void load_cases();
    int file;
    string line;
    case_t c;
    int fields;
    int legal, checks;
    file = $fopen("dv/tests/cases/decode_cases.txt", "r");
    if (file == 0) begin
      fail("cannot open dv/tests/cases/decode_cases.txt");
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() < 8 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%h %h %d %d %d %d %h %h %d %h %h %d %d %h %h %h",
          c.insn,
          c.vtype,
          c.avl,
          c.setup_vl,
          c.vstart,
          c.frm,
          c.rs1,
          c.rs2,
          legal,
          checks,
          c.scalar,
          c.vl,
          c.evl,
          c.uop_scalar,
          c.rd_groups,
          c.wr_groups
      );
      if (fields != 16) begin
        fail($sformatf("bad case line: %s", line));
        break;
      end
      c.legal = legal[0];
      c.checks = checks[4:0];
      c.asm_text = line.substr(line.len() > 150 ? 150 : 0, line.len() - 2);
      for (int index = 0; index < line.len(); index++) begin
        if (line[index] == "#") begin
          c.asm_text = line.substr(index + 2, line.len() - 2);
          break;
        end
      end
      cases.push_back(c);
    end
    $fclose(file);
  endfunction

  task automatic run_case(input case_t c);
    resp_t r;
    logic [TAG_W-1:0] tag;
    int uops_before;
    string name;
    name = $sformatf("'%s' at vtype %0h vstart %0d", c.asm_text, c.vtype, c.vstart);

    set_vtype(c.vtype, c.avl);
    if (c.vstart != 0) run_and_check(CsrwVstart, XLEN'(c.vstart), '0, 1'b0, r);
    uops_before = uops.size();
    issue(c.insn, c.rs1, c.rs2, c.frm, tag);
    wait_response(tag, r);

    if (r.trap == c.legal) begin
      fail($sformatf("%s: trap %0d, expected %0d", name, r.trap, !c.legal));
    end else if (uops.size() != uops_before + int'(c.checks[4])) begin
      fail($sformatf(
           "%s: %0d uops dispatched, expected %0d", name, uops.size() - uops_before, c.checks[4]));
    end else if (!c.legal) begin
      if (r.cause != CAUSE_ILLEGAL_INSN || r.tval != XLEN'(c.insn) || r.vstart != c.vstart) begin
        fail($sformatf(
             "%s: trap fields cause %0d tval %0h vstart %0d", name, r.cause, r.tval, r.vstart));
      end
      pulse_kill();
      wait_kill_done();
    end else begin
      if (c.checks[0] && r.scalar != c.scalar) begin
        fail($sformatf("%s: scalar %0h, expected %0h", name, r.scalar, c.scalar));
      end
      if (c.checks[1] && r.vl != c.vl)
        fail($sformatf("%s: vl %0d, expected %0d", name, r.vl, c.vl));
      if (c.checks[4]) begin
        uop_t u;
        u = uops[uops.size()-1];
        if (c.checks[2] && u.vl != c.evl) begin
          fail($sformatf("%s: uop vl %0d, expected %0d", name, u.vl, c.evl));
        end
        if (c.checks[3] && u.scalar != c.uop_scalar) begin
          fail($sformatf("%s: uop scalar %0h, expected %0h", name, u.scalar, c.uop_scalar));
        end
        if (u.rd_groups != c.rd_groups) begin
          fail($sformatf("%s: rd_groups %h, expected %h", name, u.rd_groups, c.rd_groups));
        end
        if (u.wr_groups != c.wr_groups) begin
          fail($sformatf("%s: wr_groups %h, expected %h", name, u.wr_groups, c.wr_groups));
        end
        uops_checked++;
      end
    end
  endtask

  task automatic test_decode();
    load_cases();
    foreach (cases[index]) begin
      run_case(cases[index]);
      if (errors != 0) return;
    end
    $display("decode: %0d cases, %0d uops checked", cases.size(), uops_checked);
  endtask

  // Widening overlap: a wider destination may overlap a narrow source only in
  // its highest-numbered part, and only when the source EMUL is 1 or more
  // (RISC-V V extension 1.0, section 5.2)
  function automatic logic widen_legal(input int dest, input int dest_emul, input int source,
                                       input int source_emul);
    int dest_regs, source_regs;
    dest_regs   = 1 << ((dest_emul > 0) ? dest_emul : 0);
    source_regs = 1 << ((source_emul > 0) ? source_emul : 0);
    if (dest % dest_regs != 0 || source % source_regs != 0) return 1'b0;
    if (source + source_regs <= dest || dest + dest_regs <= source) return 1'b1;
    return source_emul >= 0 && source == dest + dest_regs - source_regs;
  endfunction

  function automatic logic [31:0] opmvv(input logic [5:0] funct6, input int vd, input int vs2,
                                        input int vs1);
    return {funct6, 1'b1, 5'(vs2), 5'(vs1), 3'd2, 5'(vd), 7'h57};
  endfunction

  task automatic widen_case(input logic [31:0] insn, input int lmul, input logic legal);
    resp_t r;
    logic [TAG_W-1:0] tag;
    string name;
    name = $sformatf("vwadd %08h (vd %0d vs2 %0d vs1 %0d)", insn, insn[11:7], insn[24:20],
                     insn[19:15]);

    issue(insn, '0, '0, 3'd0, tag);
    wait_response(tag, r);
    if (r.trap == legal) begin
      fail($sformatf("%s at LMUL 2^%0d: trap %0d, expected %0d", name, lmul, r.trap, !legal));
    end
    if (r.trap) begin
      pulse_kill();
      wait_kill_done();
    end
  endtask

  // Every vd below v16 against every narrow source at every LMUL of e8, in
  // vwadd.vv (vs2, then vs1) and vwadd.wv (vs1). The other source is placed
  // 16 registers away from vd.
  task automatic test_widen_overlap();
    localparam logic [5:0] Vwadd = 6'h31;
    localparam logic [5:0] VwaddW = 6'h35;
    localparam vlmul_e Lmuls[6] = '{LMUL_F8, LMUL_F4, LMUL_F2, LMUL_1, LMUL_2, LMUL_4};
    localparam int LmulLog2[6] = '{-3, -2, -1, 0, 1, 2};
    int count;
    count = 0;

    for (int index = 0; index < 6; index++) begin
      int lmul;
      lmul = LmulLog2[index];
      set_vtype(XLEN'(Lmuls[index]), 64'd8);
      for (int vd = 0; vd < 16; vd++) begin
        int   other;
        logic legal;
        other = ((vd + 16) % 32) & ~7;
        for (int source = 0; source < NUM_VREGS; source++) begin
          legal = widen_legal(vd, lmul + 1, source, lmul);
          widen_case(opmvv(Vwadd, vd, source, other), lmul, legal);
          widen_case(opmvv(Vwadd, vd, other, source), lmul, legal);
          widen_case(opmvv(VwaddW, vd, other, source), lmul, legal);
          count += 3;
          if (errors != 0) return;
        end
      end
    end
    $display("widen_overlap: %0d cases", count);
  endtask

  function automatic behavior_t behavior(input int complete_delay, input int prepass_delay,
                                         input int moved_delay, input pp_kind_e kind,
                                         input int elem);
    behavior_t b;
    b = default_behavior();
    b.complete_delay = complete_delay;
    b.prepass_delay = prepass_delay;
    b.moved_delay = moved_delay;
    b.pp_kind = kind;
    b.elem = elem;
    b.tval = 64'h2000 + XLEN'(4 * elem);
    return b;
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Kill with and without a commit pointer, and an issue in the kill cycle
  task automatic test_kill();
    logic [TAG_W-1:0] tags[6];
    resp_t r;
    int ready_high_in_window;

    set_vtype(64'h10, 64'd8);

    // No pointer: everything decoded responds, the queue is flushed
    for (int index = 0; index < 3; index++) behaviors.push_back(behavior(40, 0, -1, PP_CLEAR, 0));
    for (int index = 0; index < 6; index++) issue(VaddVv, '0, '0, 3'd0, tags[index]);
    wait_cycles(2);
    @(negedge clk);
    kill = 1'b1;
    issue_valid = 1'b1;
    issue_req = '{insn: VaddVv, rs1: '0, rs2: '0, frm: '0, tag: next_tag};
    @(negedge clk);
    kill = 1'b0;
    issue_valid = 1'b0;
    next_tag++;
    ready_high_in_window = 0;
    while (kill_dones == 0) begin
      if (issue_ready) ready_high_in_window++;
      @(negedge clk);
    end
    if (ready_high_in_window != 0) fail("ready high between kill and kill done");
    if (!issue_ready) fail("ready low in the cycle after kill done");
    if (!responded(tags[0]) || !responded(tags[1]) || !responded(tags[2])) begin
      fail("slotted instructions older than no pointer were flushed");
    end
    if (responded(next_tag - 1)) fail("issue in the kill cycle got a response");
    responses.delete();

    // Uncommitted pointer: it and everything younger are flushed
    behaviors.push_back(behavior(30, 0, -1, PP_CLEAR, 0));
    behaviors.push_back(behavior(5, 200, -1, PP_CLEAR, 0));
    behaviors.push_back(behavior(5, 0, -1, PP_CLEAR, 0));
    issue(VaddVv, '0, '0, 3'd0, tags[0]);
    issue(Vle32, 64'h1000, '0, 3'd0, tags[1]);
    issue(VaddVv, '0, '0, 3'd0, tags[2]);
    wait_cycles(8);
    pulse_kill();
    wait_kill_done();
    if (!responded(tags[0]) || responded(tags[1]) || responded(tags[2])) begin
      fail("uncommitted pointer kill");
    end
    responses.delete();

    // Committed pointer (moved) survives and responds before kill done; the
    // register file side keeps the kill open a while
    behaviors.push_back(behavior(5, 40, 2, PP_CLEAR, 0));
    issue(Vle32, 64'h1000, '0, 3'd0, tags[0]);
    issue(VaddVv, '0, '0, 3'd0, tags[1]);
    wait_cycles(8);
    ready_high_in_window = kill_dones;
    @(negedge clk);
    kill = 1'b1;
    lsu_kill_busy = 1'b1;
    @(negedge clk);
    kill = 1'b0;
    wait_cycles(60);
    if (kill_dones != ready_high_in_window) fail("kill done while the load unit was busy");
    lsu_kill_busy = 1'b0;
    wait_kill_done();
    if (!responded(tags[0]) || responded(tags[1])) fail("committed pointer kill");
    responses.delete();

    run_and_check(CsrrVl, '0, '0, 1'b0, r);
    if (r.scalar != 64'd8) fail("vl after kills");
  endtask

  // The kill takes effect in the cycle after kill_i. An instruction
  // transferred in the kill_i cycle is discarded, and one presented in the
  // next cycle meets a low ready and is taken after kill done, decoded against
  // the architectural CSRs.
  task automatic test_kill_cycle();
    logic [TAG_W-1:0] tags[3];
    logic [TAG_W-1:0] in_kill_tag, after_kill_tag;
    resp_t r;
    int dones, waited;

    for (int gap = 0; gap < 3; gap++) begin
      set_vtype(64'h10, 64'd8);
      responses.delete();

      // An uncleared load, and a vsetvli and a vadd behind it
      behaviors.push_back(behavior(5, 300, -1, PP_CLEAR, 0));
      issue(Vle32, 64'h1000, '0, 3'd0, tags[0]);
      issue(VsetvliE32, 64'd3, '0, 3'd0, tags[1]);
      issue(VaddVv, '0, '0, 3'd0, tags[2]);
      wait_cycles(6 + gap);
      dones = kill_dones;

      // Kill, with an instruction transferred in the same cycle
      @(negedge clk);
      kill = 1'b1;
      issue_valid = 1'b1;
      issue_req = '{insn: CsrrVl, rs1: '0, rs2: '0, frm: '0, tag: next_tag};
      in_kill_tag = next_tag;
      next_tag++;
      #1;
      if (!issue_ready) fail("ready low in the kill_i cycle");

      // The cycle after: ready is low and the core keeps presenting
      @(negedge clk);
      kill = 1'b0;
      issue_req = '{insn: CsrrVl, rs1: '0, rs2: '0, frm: '0, tag: next_tag};
      after_kill_tag = next_tag;
      next_tag++;
      #1;
      if (issue_ready) fail("ready high in the cycle after kill_i");
      if (disp_valid) fail("dispatch offered in the flush cycle");
      waited = 0;
      while (!issue_ready) begin
        @(negedge clk);
        #1;
        if (issue_ready && kill_dones == dones) fail("ready high before kill done");
        if (++waited > 3000) begin
          fail("instruction after the kill never taken");
          dump_state();
          break;
        end
      end
      @(negedge clk);
      issue_valid = 1'b0;

      wait_response(after_kill_tag, r);
      if (r.scalar != 64'd8) begin
        fail($sformatf("vl read after the kill %0d, expected 8 (vsetvli flushed)", r.scalar));
      end
      wait_cycles(10);
      if (responded(in_kill_tag)) fail("instruction transferred in the kill_i cycle responded");
      if (responded(tags[0]) || responded(tags[1]) || responded(tags[2])) begin
        fail("instruction behind the uncleared load responded");
      end
      if (kill_dones != dones + 1) fail("one kill done per kill");
      if (errors != 0) return;
    end
  endtask

  // An illegal instruction and a faulting load stop everything younger until
  // the kill is done
  task automatic test_trap_hold();
    logic [TAG_W-1:0] tags[4];
    resp_t r;

    set_vtype(64'h10, 64'd8);
    issue(Illegal, '0, '0, 3'd0, tags[0]);
    issue(VaddVv, '0, '0, 3'd0, tags[1]);
    issue(VsetvliE32, 64'd3, '0, 3'd0, tags[2]);
    wait_response(tags[0], r);
    if (!r.trap || r.tval != XLEN'(Illegal)) fail("illegal trap fields");
    wait_cycles(30);
    if (responded(tags[1]) || responded(tags[2]) || uops.size() != 0) begin
      fail("instruction younger than an illegal one went on");
    end
    if (mem_idle != 1'b1) fail("idle low with no memory instruction");
    pulse_kill();
    wait_kill_done();
    responses.delete();

    // Faulting load with a younger vset decoded before the fault is seen
    behaviors.push_back(behavior(10, 12, -1, PP_FAULT, 4));
    issue(Vle32, 64'h2000, '0, 3'd0, tags[0]);
    issue(VsetvliE32, 64'd3, '0, 3'd0, tags[1]);
    issue(VaddVv, '0, '0, 3'd0, tags[2]);
    issue(Vse32, 64'h3000, '0, 3'd0, tags[3]);
    wait_response(tags[0], r);
    if (!r.trap || r.cause != CAUSE_LD_PAGE || r.vstart != 4 || r.tval != 64'h2010) begin
      fail($sformatf("load fault fields cause %0d vstart %0d tval %0h", r.cause, r.vstart, r.tval));
    end
    wait_cycles(30);
    if (responded(tags[1]) || responded(tags[2]) || responded(tags[3])) begin
      fail("response after a trap before the kill");
    end
    if (mem_idle) fail("idle high with a store waiting");
    pulse_kill();
    wait_kill_done();
    if (!mem_idle) fail("idle low after the kill");
    run_and_check(CsrrVstart, '0, '0, 1'b0, r);
    if (r.scalar != 64'd4) fail($sformatf("vstart after fault %0d", r.scalar));
    run_and_check(CsrrVl, '0, '0, 1'b0, r);
    if (r.scalar != 64'd8) fail("vl after fault");
    run_and_check(VaddVv, '0, '0, 1'b1, r);
    if (r.vstart != 4) fail("arithmetic with vstart 4 must trap");
    pulse_kill();
    wait_kill_done();
  endtask

  // A faulting load with two memory instructions dispatched behind it. Both
  // stay in the retire table, unanswered, from the trap response to kill done.
  task automatic test_trap_behind();
    logic [TAG_W-1:0] tags[4];
    resp_t r;

    set_vtype(64'h10, 64'd8);
    for (int round = 0; round < 2; round++) begin
      responses.delete();
      behaviors.push_back(behavior(10, 16, -1, PP_FAULT, 3));
      behaviors.push_back(behavior(5, 60, -1, PP_CLEAR, 0));
      behaviors.push_back(behavior(5, 60, -1, PP_CLEAR, 0));
      issue(Vle32, 64'h2000, '0, 3'd0, tags[0]);
      issue(Vle32, 64'h4000, '0, 3'd0, tags[1]);
      issue(Vse32, 64'h5000, '0, 3'd0, tags[2]);
      issue(VaddVv, '0, '0, 3'd0, tags[3]);
      wait_response(tags[0], r);
      if (!r.trap || r.cause != CAUSE_LD_PAGE || r.vstart != 3 || r.tval != 64'h200c) begin
        fail($sformatf("load fault fields cause %0d vstart %0d tval %0h", r.cause, r.vstart,
                       r.tval));
      end
      if (uops.size() < 3) fail($sformatf("%0d uops dispatched before the fault", uops.size()));
      wait_cycles(20 + 10 * round);
      if (responded(tags[1]) || responded(tags[2]) || responded(tags[3])) begin
        fail("response behind a trap before the kill");
      end
      pulse_kill();
      wait_kill_done();
      wait_cycles(5);
      if (responded(tags[1]) || responded(tags[2]) || responded(tags[3])) begin
        fail("instruction behind the trap responded after the kill");
      end
      run_and_check(CsrrVstart, '0, '0, 1'b0, r);
      if (r.scalar != 64'd3) fail($sformatf("vstart after fault %0d", r.scalar));
      run_and_check(CsrwVstart, '0, '0, 1'b0, r);
      uops.delete();
    end
  endtask

  // Design review R5: a vxsat write behind a saturating instruction
  task automatic test_r5();
    resp_t r;
    logic [TAG_W-1:0] tags[3];
    behavior_t b;

    set_vtype(64'h10, 64'd8);
    b = behavior(25, 0, -1, PP_CLEAR, 0);
    b.vxsat = 1'b1;
    behaviors.push_back(b);
    issue(VsaddVv, '0, '0, 3'd0, tags[0]);
    issue(CsrwiVxsat0, '0, '0, 3'd0, tags[1]);
    issue(CsrrVxsat, '0, '0, 3'd0, tags[2]);
    wait_response(tags[0], r);
    if (!r.vxsat) fail("vsadd vxsat");
    wait_response(tags[1], r);
    if (r.scalar != 64'd1) fail($sformatf("csrwi vxsat,0 read old %0d", r.scalar));
    wait_response(tags[2], r);
    if (r.scalar != 64'd0) fail($sformatf("csrr vxsat read %0d, Spike reads 0", r.scalar));

    // The same through vcsr
    behaviors.push_back(b);
    issue(VsaddVv, '0, '0, 3'd0, tags[0]);
    issue(CsrwVcsr, 64'h4, '0, 3'd0, tags[1]);
    issue(CsrrVcsr, '0, '0, 3'd0, tags[2]);
    wait_response(tags[1], r);
    if (r.scalar != 64'd1) fail($sformatf("csrw vcsr read old %0d", r.scalar));
    wait_response(tags[2], r);
    if (r.scalar != 64'd4) fail($sformatf("csrr vcsr read %0d, expected 4", r.scalar));
  endtask

  // Design review R7: a trap found before the kill responds between kill and
  // kill done, for kills at several points after the fault
  task automatic test_r7();
    resp_t r;
    logic [TAG_W-1:0] tags[3];

    set_vtype(64'h10, 64'd8);
    for (int delay = 0; delay < 40; delay += 3) begin
      int dones;
      responses.delete();
      behaviors.push_back(behavior(80, 0, -1, PP_CLEAR, 0));
      behaviors.push_back(behavior(5, 6, -1, PP_FAULT, 4));
      issue(VaddVv, '0, '0, 3'd0, tags[0]);
      issue(Vle32, 64'h2000, '0, 3'd0, tags[1]);
      issue(VaddVv, '0, '0, 3'd0, tags[2]);
      wait_cycles(12 + delay);
      if (responded(tags[1])) fail("trap overtook an older instruction");
      dones = kill_dones;
      pulse_kill();
      wait_kill_done();
      if (kill_dones != dones + 1) fail("R7 needed a second kill");
      if (!responded(tags[0]) || !responded(tags[1]) || responded(tags[2])) begin
        fail($sformatf("R7 responses wrong for delay %0d", delay));
      end
      run_and_check(CsrrVstart, '0, '0, 1'b0, r);
      if (r.scalar != 64'd4) fail("R7 vstart");
      run_and_check(CsrwVstart, '0, '0, 1'b0, r);
    end
  endtask

  // Second review, case 2: the pointer has moved an element, the kill comes,
  // and its fault is found only after the kill
  task automatic test_s2();
    resp_t r;
    logic [TAG_W-1:0] tags[2];
    int dones;

    set_vtype(64'h10, 64'd8);
    behaviors.push_back(behavior(5, 40, 2, PP_FAULT, 5));
    issue(Vle32, 64'h2000, '0, 3'd0, tags[0]);
    issue(VaddVv, '0, '0, 3'd0, tags[1]);
    wait_cycles(10);
    dones = kill_dones;
    pulse_kill();
    wait_response(tags[0], r);
    if (!r.trap || r.vstart != 5) fail("fault after kill fields");
    if (kill_dones != dones) fail("kill done before the trap response");
    wait_kill_done();
    if (responded(tags[1])) fail("younger instruction responded");
    run_and_check(VsetvliE32, 64'd5, '0, 1'b0, r);
    if (r.scalar != 64'd5) fail("decode did not resume after kill done");
    run_and_check(CsrrVstart, '0, '0, 1'b0, r);
    if (r.scalar != 64'd0) fail("vstart after vsetvli");
  endtask

  // Fault-only-first load trims vl and decode waits for it
  task automatic test_ff();
    resp_t r;
    logic [TAG_W-1:0] tags[3];

    set_vtype(64'h10, 64'd16);
    behaviors.push_back(behavior(5, 20, -1, PP_TRIM, 5));
    issue(Vle32ff, 64'h2000, '0, 3'd0, tags[0]);
    issue(CsrrVl, '0, '0, 3'd0, tags[1]);
    issue(VaddVv, '0, '0, 3'd0, tags[2]);
    wait_response(tags[0], r);
    if (r.trap || r.vl != 5) fail($sformatf("ff response vl %0d", r.vl));
    wait_response(tags[1], r);
    if (r.scalar != 64'd5) fail($sformatf("vl after ff %0d", r.scalar));
    wait_response(tags[2], r);
    if (uops[uops.size()-1].vl != 5) fail("vadd after ff did not take the trimmed vl");
  endtask

  // Reset in mid traffic, then an issue right after reset
  task automatic test_reset_body();
    logic [TAG_W-1:0] tag;
    set_vtype(64'h10, 64'd8);
    behaviors.push_back(behavior(50, 0, -1, PP_CLEAR, 0));
    issue(VaddVv, '0, '0, 3'd0, tag);
    issue(VaddVv, '0, '0, 3'd0, tag);
  endtask

  task automatic run(input string name);
    unique case (name)
      "decode": test_decode();
      "widen_overlap": test_widen_overlap();
      "kill": test_kill();
      "kill_cycle": test_kill_cycle();
      "trap_hold": test_trap_hold();
      "trap_behind": test_trap_behind();
      "r5_vxsat": test_r5();
      "r7_kill_trap": test_r7();
      "s2_fault_after_kill": test_s2();
      "ff_trim": test_ff();
      "reset": test_reset_body();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Flush the bench's own bookkeeping around a reset
  function automatic void clear();
    behaviors.delete();
    issued.delete();
    responses.delete();
    uops.delete();
    next_tag = '0;
  endfunction

endmodule
