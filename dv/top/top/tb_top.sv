// Top-level testbench of mvu_top

module tb_top
  import mvu_pkg::*;
  import mvu_ref_pkg::*;
  import mvu_tb_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic       issue_valid;
  logic       issue_ready;
  issue_req_t issue;
  logic       kill;
  logic       kill_done;
  logic       resp_valid;
  logic       resp_ready;
  resp_t      resp;
  logic       tlb_req_valid;
  logic       tlb_req_ready;
  tlb_req_t   tlb_req;
  logic       tlb_rsp_valid;
  tlb_rsp_t   tlb_rsp;
  logic       ar_valid;
  logic       ar_ready;
  axi_ar_t    ar;
  logic       r_valid;
  logic       r_ready;
  axi_r_t     r;
  logic       aw_valid;
  logic       aw_ready;
  axi_aw_t    aw;
  logic       w_valid;
  logic       w_ready;
  axi_w_t     w;
  logic       b_valid;
  logic       b_ready;
  axi_b_t     b;
  logic       bus_err_irq;
  logic [PADDR_W-1:0] bus_err_addr;
  logic       bus_err_clear;
  logic       idle;

  mvu_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .issue_valid_i  (issue_valid),
    .issue_ready_o  (issue_ready),
    .issue_i        (issue),
    .kill_i         (kill),
    .kill_done_o    (kill_done),
    .resp_valid_o   (resp_valid),
    .resp_ready_i   (resp_ready),
    .resp_o         (resp),
    .tlb_req_valid_o(tlb_req_valid),
    .tlb_req_ready_i(tlb_req_ready),
    .tlb_req_o      (tlb_req),
    .tlb_rsp_valid_i(tlb_rsp_valid),
    .tlb_rsp_i      (tlb_rsp),
    .axi_ar_valid_o (ar_valid),
    .axi_ar_ready_i (ar_ready),
    .axi_ar_o       (ar),
    .axi_r_valid_i  (r_valid),
    .axi_r_ready_o  (r_ready),
    .axi_r_i        (r),
    .axi_aw_valid_o (aw_valid),
    .axi_aw_ready_i (aw_ready),
    .axi_aw_o       (aw),
    .axi_w_valid_o  (w_valid),
    .axi_w_ready_i  (w_ready),
    .axi_w_o        (w),
    .axi_b_valid_i  (b_valid),
    .axi_b_ready_o  (b_ready),
    .axi_b_i        (b),
    .bus_err_irq_o  (bus_err_irq),
    .bus_err_addr_o (bus_err_addr),
    .bus_err_clear_i(bus_err_clear),
    .idle_o         (idle)
  );

  tb_core u_core (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .issue_valid_o  (issue_valid),
    .issue_ready_i  (issue_ready),
    .issue_o        (issue),
    .kill_o         (kill),
    .kill_done_i    (kill_done),
    .resp_valid_i   (resp_valid),
    .resp_ready_o   (resp_ready),
    .resp_i         (resp),
    .bus_err_irq_i  (bus_err_irq),
    .bus_err_clear_o(bus_err_clear),
    .idle_i         (idle)
  );

  tb_tlb u_tlb (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .kill_i     (kill),
    .req_valid_i(tlb_req_valid),
    .req_ready_o(tlb_req_ready),
    .req_i      (tlb_req),
    .rsp_valid_o(tlb_rsp_valid),
    .rsp_o      (tlb_rsp)
  );

  tb_axi_mem u_mem (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ar_valid_i     (ar_valid),
    .ar_ready_o     (ar_ready),
    .ar_i           (ar),
    .r_valid_o      (r_valid),
    .r_ready_i      (r_ready),
    .r_o            (r),
    .aw_valid_i     (aw_valid),
    .aw_ready_o     (aw_ready),
    .aw_i           (aw),
    .w_valid_i      (w_valid),
    .w_ready_o      (w_ready),
    .w_i            (w),
    .b_valid_o      (b_valid),
    .b_ready_i      (b_ready),
    .b_o            (b),
    .bus_err_irq_i  (bus_err_irq),
    .bus_err_addr_i (bus_err_addr),
    .bus_err_clear_i(bus_err_clear)
  );

  tb_port_checks u_checks (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .issue_valid_i  (issue_valid),
    .issue_ready_o  (issue_ready),
    .issue_i        (issue),
    .kill_i         (kill),
    .kill_done_o    (kill_done),
    .resp_valid_o   (resp_valid),
    .resp_ready_i   (resp_ready),
    .resp_o         (resp),
    .tlb_req_valid_o(tlb_req_valid),
    .tlb_req_ready_i(tlb_req_ready),
    .tlb_req_o      (tlb_req),
    .axi_ar_valid_o (ar_valid),
    .axi_ar_ready_i (ar_ready),
    .axi_ar_o       (ar),
    .axi_r_ready_o  (r_ready),
    .axi_aw_valid_o (aw_valid),
    .axi_aw_ready_i (aw_ready),
    .axi_aw_o       (aw),
    .axi_w_valid_o  (w_valid),
    .axi_w_ready_i  (w_ready),
    .axi_w_o        (w),
    .axi_b_ready_o  (b_ready),
    .bus_err_irq_o  (bus_err_irq),
    .idle_o         (idle)
  );

  tb_coverage_reset u_coverage_reset (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  // Clock and cycle count. The count moves on the falling edge, so every
  // model sees the same value at the rising edge.
  always #5 clk = ~clk;

  longint program_deadline = -1;

  always @(negedge clk) begin
    if (env != null) begin
      env.cycle++;
      if (!env.failed && env.cycle - env.last_progress > longint'(env.watchdog_cycles)) begin
        report_waiting();
        env.fail($sformatf("watchdog: no progress for %0d cycles at program item %0d of %0d",
                           env.watchdog_cycles, env.pc, env.prog.size()));
      end
      if (!env.failed && program_deadline >= 0 && env.cycle > program_deadline) begin
        report_waiting();
        env.fail("program did not finish in time");
      end
      if (!env.failed && !env.done &&
          env.cycle - env.last_resp_cycle > longint'(env.response_limit)) begin
        report_waiting();
        env.fail($sformatf("no response for %0d cycles at program item %0d of %0d, %0d kills",
                           env.response_limit, env.pc, env.prog.size(), env.kills));
      end
    end
  end

  // What is still outstanding when a run stalls
  function automatic void report_waiting();
    $display("waiting: core: %s", u_core.waiting());
    $display("waiting: TLB: %s", u_tlb.waiting());
    $display("waiting: AXI: %s", u_mem.waiting());
    $display("waiting: idle_o %0d issue_valid %0d issue_ready %0d resp_valid %0d resp_ready %0d",
             idle, issue_valid, issue_ready, resp_valid, resp_ready);
  endfunction

  // Chaining inside the block: the first bank write of a watched group
  // (wr_done) to the first granted operand request of another slot that
  // reads that group from the banks (vrf_rq). Sampled at the falling edge,
  // where the handshakes of the coming rising edge are settled.
  bit                    chain_armed;
  logic [NUM_GROUPS-1:0] chain_watch;
  longint                chain_clock;
  longint                chain_write_at;
  longint                chain_read_at;
  int                    chain_slot;
  int                    chain_group;

  function automatic void arm_chain(logic [NUM_GROUPS-1:0] groups);
    chain_watch = groups;
    chain_write_at = -1;
    chain_read_at = -1;
    chain_armed = 1'b1;
  endfunction

  function automatic bit reads_group(op_req_t request, int group);
    opnd_sel_t selects[3] = '{request.a, request.b, request.c};
    foreach (selects[k])
      if (selects[k].valid && selects[k].read && int'(selects[k].group) == group) return 1'b1;
    return 1'b0;
  endfunction

  // The gate-level netlist keeps no internal channel names, so the netlist
  // build (MVU_NETLIST) leaves this probe out and runs no chaining test.
`ifndef MVU_NETLIST
  always @(negedge clk) begin
    chain_clock++;
    if (chain_armed && rst_n) begin
      if (chain_write_at >= 0 && chain_read_at < 0) begin
        for (int q = 0; q < NUM_RQ; q++) begin
          if (u_dut.vrf_rq_valid[q] && u_dut.vrf_rq_ready[q] &&
              int'(u_dut.vrf_rq[q].slot) != chain_slot && reads_group(u_dut.vrf_rq[q], chain_group))
            chain_read_at = chain_clock;
        end
      end
      if (chain_write_at < 0) begin
        for (int p = 0; p < NUM_WP; p++) begin
          if (u_dut.wr_done[p].valid && chain_watch[u_dut.wr_done[p].group] && chain_write_at < 0) begin
            chain_write_at = chain_clock;
            chain_slot = int'(u_dut.wr_done[p].slot);
            chain_group = int'(u_dut.wr_done[p].group);
          end
        end
      end
    end
  end
`endif

  // idle_o promises that no AXI transaction is outstanding
  always @(negedge clk) begin
    if (env != null && rst_n && idle && u_mem.leftover() != "")
      env.fail($sformatf("idle_o high with AXI transactions outstanding: %s", u_mem.leftover()));
  end

  // Events around one watched program item, on one clock: its issue, the
  // first TLB answer, the first ARVALID and AWVALID, kill_i, kill_done_o and
  // its first response, with counts of TLB requests and AXI requests meanwhile
  int     watch_index = -1;
  longint watch_clock;
  longint watch_issue_at;
  longint watch_tlb_at;
  longint watch_ar_at;
  longint watch_aw_at;
  longint watch_kill_at;
  longint watch_done_at;
  longint watch_resp_at;
  int     watch_tlb_requests;
  int     watch_axi_requests;

  function automatic void watch(int index);
    watch_index = index;
    watch_issue_at = -1;
    watch_tlb_at = -1;
    watch_ar_at = -1;
    watch_aw_at = -1;
    watch_kill_at = -1;
    watch_done_at = -1;
    watch_resp_at = -1;
    watch_tlb_requests = 0;
    watch_axi_requests = 0;
  endfunction

  always @(negedge clk) begin
    watch_clock++;
    if (watch_index >= 0 && rst_n) begin
      if (issue_valid && issue_ready && !kill && u_core.issue_index_q == watch_index &&
          watch_issue_at < 0)
        watch_issue_at = watch_clock;
      if (tlb_rsp_valid && watch_tlb_at < 0) watch_tlb_at = watch_clock;
      if (ar_valid && watch_ar_at < 0) watch_ar_at = watch_clock;
      if (aw_valid && watch_aw_at < 0) watch_aw_at = watch_clock;
      if (kill && watch_kill_at < 0) watch_kill_at = watch_clock;
      if (kill_done && watch_done_at < 0) watch_done_at = watch_clock;
      if (resp_valid && resp_ready && u_core.inflight.size() > 0 &&
          u_core.inflight[0].index == watch_index && watch_resp_at < 0)
        watch_resp_at = watch_clock;
      if (tlb_req_valid && tlb_req_ready) watch_tlb_requests++;
      if ((ar_valid && ar_ready) || (aw_valid && aw_ready)) watch_axi_requests++;
    end
  end

  // Test tasks and functions stay out of line, so each is compiled once
  // instead of into every caller. Verilator flags their use of testbench
  // state as IMPURE, which only matters for state read by continuous logic.
  /* verilator lint_off IMPURE */
  task automatic wait_cycles(int count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  // The time limit of run_program is checked at the clock, so that the stall
  // report is not inlined into every test that runs a program
  task automatic run_program(int limit = 2_000_000);
    /*verilator no_inline_task*/
    program_deadline = env.cycle + longint'(limit);
    do @(posedge clk); while (!env.done);
    program_deadline = -1;
  endtask

  // Reset in the middle of traffic. Everything in flight is lost, so the
  // model restarts from the CSR reset values and the memory as it is, and
  // the registers are loaded again.
  task automatic pulse_reset(int length);
    #3 rst_n = 1'b0;
    #1;
    env.model.reset();
    env.model.mem = env.mem;
    for (int r = 24; r >= 0; r -= 8)
      env.prog.insert(env.pc, vl_whole(8, 64, r, VA_INIT + 64'(r * 64)));
    env.resets++;
    repeat (length) @(posedge clk);
    @(negedge clk);
    env.progress();
    rst_n = 1'b1;
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_spike.svh"
  `include "tb_top_fp_tests.svh"
  `include "tb_top_perm_tests.svh"
  `include "tb_top_mem_tests.svh"
  `include "tb_top_commit_tests.svh"
  `include "tb_top_bus_error_tests.svh"
  `include "tb_top_order_tests.svh"
  `include "tb_top_war_tests.svh"
  `include "tb_top_bw_tests.svh"
  `include "tb_top_progress_tests.svh"
  `include "tb_top_trap_kill_tests.svh"
  `include "tb_top_latency_tests.svh"
  `include "tb_top_sparse_tests.svh"
  /* verilator lint_on IMPURE */

  // Debugging aid only: +dut_assert_off silences the design's own assertions
  // so a run can go on past a known fault to show the next one
  initial if ($test$plusargs("dut_assert_off")) $assertoff(0, u_dut);

  initial begin
    string test_name;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(seed, test_name);
    env.standard_map();

    // Reset starts with an edge, so the block's asynchronous reset acts
    // before the first clock edge
    #1 rst_n = 1'b0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_test(test_name);

    if (!env.failed) begin
      $display("responses %0d traps %0d kills %0d flushed %0d tlb faults %0d bus errors %0d resets %0d cycles %0d",
               env.responses, env.traps, env.kills, env.flushed, env.tlb_faults,
               env.bus_errors, env.resets, env.cycle);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
