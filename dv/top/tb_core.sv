// Scalar core model: issues the test program, checks responses, kills
module tb_core
  import mvu_pkg::*;
  import mvu_ref_pkg::*;
  import mvu_tb_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  output logic       issue_valid_o,
  input  logic       issue_ready_i,
  output issue_req_t issue_o,

  output logic       kill_o,
  input  logic       kill_done_i,

  input  logic       resp_valid_i,
  output logic       resp_ready_o,
  input  resp_t      resp_i,

  input  logic       bus_err_irq_i,
  output logic       bus_err_clear_o,

  input  logic       idle_i
);

  typedef struct {
    int         index;
    issue_req_t req;
    longint     cycle;
  } inflight_t;

  inflight_t  inflight[$];
  bit [VLEN-1:0] model_regs[32];
  logic       issue_valid_q;
  issue_req_t issue_q;
  int         issue_index_q;
  logic       kill_q;
  logic       kill_pending;
  logic       kill_same_pick_q;
  logic       kill_comb;
  logic       resp_ready_q;
  logic       clear_q;
  logic [TAG_W-1:0] tag_q;
  bit         trap_taken;
  logic       trap_taken_q;
  int         trap_index;
  ref_resp_t  trap_resp;
  int         kill_delay;
  bit         bus_irq_kill_done;
  bit         first_cycle;
  bit         cleared_vstart;
  bit         offering;
  bit         trace = $test$plusargs("trace");
  bit         trace_model = $test$plusargs("trace_model");
  bit         ignore_unused_fields = $test$plusargs("ignore_unused_fields");
  tb_rand     rng;

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign resp_ready_o = resp_ready_q;
  assign bus_err_clear_o = clear_q;

  // The core may kill in the cycle in which it takes a trap response
  // Gated by registered state only, so the block never races the change
  assign kill_comb = kill_same_pick_q && !kill_pending && !kill_q && !trap_taken_q &&
                     resp_valid_i && resp_ready_q && resp_i.trap;
  assign kill_o = kill_q || kill_comb;

  function automatic string item_text(int index);
    if (index < 0 || index >= env.prog.size()) return "?";
    return $sformatf("#%0d %s [insn %08h rs1 %h rs2 %h]", index, env.prog[index].text,
                     env.prog[index].insn, env.prog[index].rs1, env.prog[index].rs2);
  endfunction

  function automatic string resp_text(resp_t r);
    return $sformatf("tag %0d trap %0d cause %0d tval %h vstart %0d fflags %b vxsat %0d vl %0d scalar %h",
                     r.tag, r.trap, r.cause, r.tval, r.vstart, r.fflags, r.vxsat, r.vl, r.scalar);
  endfunction

  function automatic string expect_text(ref_resp_t r);
    return $sformatf("trap %0d cause %0d tval %h vstart %0d fflags %b vxsat %0d vl %0d scalar %h",
                     r.trap, r.cause, r.tval, r.vstart, r.fflags, r.vxsat, r.vl, r.scalar);
  endfunction

  // Step the model for the oldest accepted instruction and compare
  function automatic void take_response(resp_t r);
    inflight_t head;
    ref_resp_t expected;
    bit        bad;

    if (inflight.size() == 0) begin
      env.fail($sformatf("response with no instruction outstanding: %s", resp_text(r)));
      return;
    end
    if (trap_taken) begin
      env.fail($sformatf("response after a trap response and before kill_done_o: %s",
                         resp_text(r)));
      return;
    end
    head = inflight.pop_front();
    if (r.tag != head.req.tag) begin
      env.fail($sformatf("response out of order: tag %0d, expected tag %0d for %s", r.tag,
                         head.req.tag, item_text(head.index)));
      return;
    end

    if (trace_model) model_regs = env.model.vreg;
    expected = env.model.step(head.req);
    env.after_step(head.index, expected);
    if (trace_model)
      foreach (model_regs[q])
        if (model_regs[q] != env.model.vreg[q])
          env.note($sformatf("model v%0d %h after %s", q, env.model.vreg[q],
                             item_text(head.index)));
    bad = r.trap != expected.trap || r.vl != expected.vl;
    if (expected.trap)
      bad |= r.cause != expected.cause || r.tval != expected.tval ||
             r.vstart != expected.vstart;
    else
      bad |= r.fflags != expected.fflags || r.vxsat != expected.vxsat ||
             r.scalar != expected.scalar;

    // Fields of the other kind of response must be zero; +ignore_unused_fields
    // skips this while a known fault there is open, for debugging only
    if (!ignore_unused_fields) begin
      if (expected.trap) bad |= r.fflags != 0 || r.vxsat != 0 || r.scalar != 0;
      else bad |= r.cause != 0 || r.tval != 0 || r.vstart != 0;
    end
    if (bad) begin
      $display("response mismatch for %s", item_text(head.index));
      $display("  expected %s", expect_text(expected));
      $display("  seen     %s", resp_text(r));
      env.fail($sformatf("response mismatch for %s", item_text(head.index)));
      return;
    end

    if (trace) env.note($sformatf("response %s for %s", resp_text(r), item_text(head.index)));
    env.responses++;
    env.resp_cycle[head.index] = env.cycle;
    if (r.trap) env.trap_prev_resp_cycle = env.last_resp_cycle;
    env.last_resp_cycle = env.cycle;
    env.progress();
    if (r.trap) begin
      env.traps++;
      if (r.cause == CAUSE_ILLEGAL_INSN) env.illegal_traps++;
      env.trap_resp_cycle = env.cycle;
      trap_taken = 1'b1;
      trap_index = head.index;
      trap_resp = expected;
      kill_delay = rng.range(0, 3);
      if (env.next_trap_kill() > 0) kill_delay = env.next_trap_kill() - 1;
      if (env.trap_kill_next.size() > 0) void'(env.trap_kill_next.pop_front());
    end
  endfunction

  // Fault handler: map the page and retry, or skip the instruction
  function automatic int handle_trap();
    bit [VPN_W-1:0] vpn = trap_resp.tval[63:PAGE_OFFSET_W];
    cleared_vstart = 1'b0;
    if (env.trap_policy == TRAP_RETRY && trap_resp.cause != CAUSE_ILLEGAL_INSN) begin
      foreach (env.fix_vpn[k]) begin
        if (env.fix_vpn[k] == vpn) begin
          env.model.pages[vpn] = env.fix_page[k];
          return trap_index;
        end
      end
    end
    if (env.trap_policy != TRAP_SKIP && env.model.vstart != 0) begin
      env.prog.insert(trap_index + 1, csrwi(CSR_VSTART, 5'd0));
      cleared_vstart = 1'b1;
    end
    return trap_index + 1;
  endfunction

  // Register dump and full compare at the resume point
  function automatic void insert_check(int at);
    prog_item_t items[$];
    for (int r = 0; r < 32; r += 8) items.push_back(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
    items.push_back(ctl_item(IT_CHECK));
    for (int k = items.size() - 1; k >= 0; k--) env.prog.insert(at, items[k]);
  endfunction

  function automatic void finish_kill();
    int resume = env.pc;
    env.kills++;
    if (inflight.size() > 0) begin
      env.flushed += inflight.size();
      resume = inflight[0].index;
      inflight.delete();
    end
    if (issue_valid_q && issue_index_q < resume) resume = issue_index_q;
    if (offering) resume = issue_index_q;
    if (trap_taken) resume = handle_trap();
    trap_taken = 1'b0;
    env.pc = resume;

    // A register dump would consume a pending vstart, so the check goes
    // behind the handler's vstart clear or is left out
    if (env.check_after_kill) begin
      if (env.model.vstart == 0) insert_check(resume);
      else if (cleared_vstart) insert_check(resume + 1);
    end
  endfunction

  function automatic bit drained();
    return inflight.size() == 0 && !issue_valid_q && !kill_pending && !kill_q && idle_i &&
           !trap_taken;
  endfunction

  function automatic bit [63:0] scalar_read(bit [63:0] vaddr, int size);
    bit [63:0] value = '0;
    bit [47:0] paddr = env.phys(vaddr);
    for (int b = 0; b < size; b++) value[8*b+:8] = env.peek(paddr + 48'(b));
    return value;
  endfunction

  // Scalar accesses and checkpoints run only with nothing outstanding
  function automatic bit run_control(prog_item_t item);
    if (!drained()) return 1'b0;
    case (item.kind)
      IT_SCALAR_LD: begin
        bit [63:0] seen = scalar_read(item.addr, item.size);
        bit [63:0] expected = '0;
        bit [47:0] paddr = env.phys(item.addr);
        for (int b = 0; b < item.size; b++)
          expected[8*b+:8] = env.model.mem.exists(paddr + 48'(b)) ?
                             env.model.mem[paddr + 48'(b)] : 8'd0;
        if (seen != expected)
          env.fail($sformatf("scalar load at %h: expected %h seen %h", item.addr, expected,
                             seen));
      end
      IT_SCALAR_ST: begin
        bit [47:0] paddr = env.phys(item.addr);
        for (int b = 0; b < item.size; b++) env.poke(paddr + 48'(b), item.data[8*b+:8]);
      end
      IT_CHECK: begin
        int mismatches = env.compare_state($sformatf("check at item %0d", env.pc));
        if (mismatches != 0)
          env.fail($sformatf("%0d mismatches in registers or memory at item %0d", mismatches,
                             env.pc));
      end
      IT_UNMAP: env.unmap(item.addr);
      default: ;
    endcase
    env.progress();
    return 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (env != null && rng == null) rng = new(64'(env.seed) + 64'd202);
    if (env == null) begin
    end else if (!rst_ni) begin
      if (inflight.size() > 0) env.pc = inflight[0].index;
      else if (issue_valid_q && issue_index_q < env.pc) env.pc = issue_index_q;
      inflight.delete();
      kill_q <= 1'b0;
      kill_pending <= 1'b0;
      kill_same_pick_q <= 1'b0;
      resp_ready_q <= 1'b0;
      clear_q <= 1'b0;
      trap_taken = 1'b0;
      trap_taken_q <= 1'b0;
      bus_irq_kill_done = 1'b0;
      offering = 1'b0;
      first_cycle = 1'b1;
      tag_q <= 8'd1;

      // Present the next instruction during reset so it is offered in the
      // first cycle after the release
      if (env != null && env.issue_at_release && env.pc < env.prog.size() &&
          env.prog[env.pc].kind == IT_VEC) begin
        issue_q.insn <= env.prog[env.pc].insn;
        issue_q.rs1 <= env.prog[env.pc].rs1;
        issue_q.rs2 <= env.prog[env.pc].rs2;
        issue_q.frm <= env.prog[env.pc].frm;
        issue_q.tag <= 8'd0;
        issue_index_q <= env.pc;
        issue_valid_q <= 1'b1;
      end else begin
        issue_valid_q <= 1'b0;
        issue_index_q <= 0;
      end
    end else begin
      logic       next_valid;
      issue_req_t next_req;
      int         next_index;
      logic       raise_kill;
      logic       killing;

      if (first_cycle && env.issue_at_release && issue_valid_q && !issue_ready_i)
        env.fail("instruction offered in the first cycle after reset was not accepted");
      first_cycle = 1'b0;

      next_valid = issue_valid_q;
      next_req = issue_q;
      next_index = issue_index_q;
      killing = kill_o;

      // Responses first: one in the cycle of kill_done still counts
      if (resp_valid_i && resp_ready_q) take_response(resp_i);

      // Issue transfer, discarded in the cycle of a kill
      if (issue_valid_q && issue_ready_i) begin
        if (offering && !killing) begin
          if (env.cycle != env.last_kill_done_cycle + 1)
            env.fail($sformatf("%s offered from the cycle after kill_i was accepted at cycle %0d, kill_done_o at %0d",
                               item_text(issue_index_q), env.cycle, env.last_kill_done_cycle));
          env.offer_accepted_cycle = env.cycle;
          env.offer_after_kill = -1;
          offering = 1'b0;
        end
        if (!killing) begin
          inflight.push_back('{index: issue_index_q, req: issue_q, cycle: env.cycle});
          if (trace) env.note($sformatf("issue tag %0d %s", issue_q.tag, item_text(issue_index_q)));
          env.pc = issue_index_q + 1;
          if (issue_index_q == env.kill_after_index) begin
            env.kill_at_cycle = env.cycle + longint'(env.kill_after_delay);
            env.kill_after_index = -1;
          end
        end
        next_valid = 1'b0;
      end

      if (killing) begin
        if (trace) env.note("kill");
        kill_pending <= 1'b1;
      end
      if (kill_done_i) begin
        if (!kill_pending) env.fail("kill_done_o without a kill");
        kill_pending <= 1'b0;
        if (trace) env.note($sformatf("kill done, %0d flushed", inflight.size()));
        env.last_kill_done_cycle = env.cycle;
        finish_kill();
        if (!offering) next_valid = 1'b0;
      end

      // Kill: after a trap response, for an interrupt, or where a test asks
      raise_kill = 1'b0;
      if (!killing && !kill_pending) begin
        if (trap_taken && !kill_done_i) begin
          if (kill_delay == 0) raise_kill = 1'b1;
          else kill_delay--;
        end else if (!kill_done_i) begin
          if (env.kill_at_cycle == env.cycle) raise_kill = 1'b1;
          if (env.kill_after_fault >= 0 && env.fault_rsp_cycle >= 0 &&
              env.cycle == env.fault_rsp_cycle + env.kill_after_fault) begin
            raise_kill = 1'b1;
            env.fault_rsp_cycle = -1;
            env.kill_after_fault = -1;
          end
          if (env.irq_per_10k > 0 && inflight.size() > 0 &&
              int'(rng.next() % 10000) < env.irq_per_10k)
            raise_kill = 1'b1;
          if (bus_err_irq_i && !bus_irq_kill_done && env.irq_per_10k > 0) begin
            raise_kill = 1'b1;
            bus_irq_kill_done = 1'b1;
          end
        end
      end
      if (env.pc < env.prog.size() && env.prog[env.pc].kind == IT_KILL && !killing &&
          !kill_pending && !kill_done_i && !trap_taken && !next_valid) begin
        raise_kill = 1'b1;
        env.pc++;
      end
      kill_q <= raise_kill;
      if (raise_kill && next_valid && rng.chance(50)) next_valid = 1'b0;
      if (killing) begin
        next_valid = 1'b0;
        if (env.offer_after_kill >= 0 && env.offer_after_kill < env.prog.size()) begin
          next_valid = 1'b1;
          next_index = env.offer_after_kill;
          next_req.insn = env.prog[next_index].insn;
          next_req.rs1 = env.prog[next_index].rs1;
          next_req.rs2 = env.prog[next_index].rs2;
          next_req.frm = env.prog[next_index].frm;
          next_req.tag = tag_q;
          tag_q <= tag_q + 1'b1;
          offering = 1'b1;
        end
      end

      // Bus error interrupt clear, sometimes while a new error arrives
      clear_q <= 1'b0;
      if (bus_err_irq_i && !clear_q && rng.chance(env.bus_clear_pct)) begin
        clear_q <= 1'b1;
        bus_irq_kill_done = 1'b0;
      end

      // Next instruction or control item
      if (!next_valid && !raise_kill && !killing && !kill_pending && !kill_done_i &&
          !trap_taken) begin
        while (env.pc < env.prog.size() && env.prog[env.pc].kind != IT_VEC &&
               env.prog[env.pc].kind != IT_KILL) begin
          if (!run_control(env.prog[env.pc])) break;
          env.pc++;
        end
        if (env.pc < env.prog.size() && env.prog[env.pc].kind == IT_VEC &&
            !rng.chance(env.issue_gap_pct)) begin
          next_valid = 1'b1;
          next_index = env.pc;
          next_req.insn = env.prog[env.pc].insn;
          next_req.rs1 = env.prog[env.pc].rs1;
          next_req.rs2 = env.prog[env.pc].rs2;
          next_req.frm = env.prog[env.pc].frm;
          next_req.tag = tag_q;
          tag_q <= tag_q + 1'b1;
        end
      end

      issue_valid_q <= next_valid;
      issue_q <= next_req;
      issue_index_q <= next_index;
      resp_ready_q <= !rng.chance(env.resp_stall_pct);
      kill_same_pick_q <= env.next_trap_kill() < 0 ? rng.chance(env.kill_same_cycle_pct) :
                          env.next_trap_kill() == 0;
      trap_taken_q <= trap_taken;
    end
  end

  // What the core still waits for, for the watchdog report
  function automatic string waiting();
    string text;
    if (inflight.size() > 0)
      text = $sformatf("%0d instructions without a response, oldest tag %0d accepted at cycle %0d: %s",
                       inflight.size(), inflight[0].req.tag, inflight[0].cycle,
                       item_text(inflight[0].index));
    else text = "no instruction without a response";
    if (issue_valid_q)
      text = {text, $sformatf("; offered and not accepted: tag %0d %s", issue_q.tag,
                              item_text(issue_index_q))};
    if (kill_q || kill_pending) text = {text, "; kill raised, no kill_done_o yet"};
    if (trap_taken) text = {text, $sformatf("; trap taken for %s, kill not finished",
                                            item_text(trap_index))};
    return text;
  endfunction

  always @(negedge clk_i) if (env != null) env.done = env.pc >= env.prog.size() && drained();

endmodule
