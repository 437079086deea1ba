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

  // Clock and cycle count. The count moves on the falling edge, so every
  // model sees the same value at the rising edge.
  always #5 clk = ~clk;

  always @(negedge clk) begin
    if (env != null) begin
      env.cycle++;
      if (env.cycle - env.last_progress > longint'(env.watchdog_cycles))
        env.fail($sformatf("watchdog: no progress for %0d cycles at program item %0d of %0d",
                           env.watchdog_cycles, env.pc, env.prog.size()));
    end
  end

  // idle_o promises that no AXI transaction is outstanding
  always @(negedge clk) begin
    if (env != null && rst_n && idle && u_mem.leftover() != "")
      env.fail($sformatf("idle_o high with AXI transactions outstanding: %s", u_mem.leftover()));
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_program(int limit = 2_000_000);
    longint start = env.cycle;
    do begin
      @(posedge clk);
      if (env.cycle - start > longint'(limit)) env.fail("program did not finish in time");
    end while (!env.done);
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
