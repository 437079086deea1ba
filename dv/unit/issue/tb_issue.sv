// Unit testbench of mvu_issue
module tb_issue;

  logic clk;
  logic rst_n;
  string test_name;
  int seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  issue_bench bench (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    bench.dump_state();
    $fatal(1);
  end

  task automatic reset_pulse(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (bench.issue_ready || bench.resp_valid || bench.disp_valid || bench.kill_done) begin
        bench.fail("ready or valid high in reset");
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "decode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Flops start random, so the reset needs a real falling edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Seeds above 1 add backpressure on dispatch and responses
    if (seed > 1) begin
      bench.dispatch_percent = 60;
      bench.ready_percent = 60;
    end

    if (test_name == "reset") begin
      bench.run(test_name);
      repeat (3) @(negedge clk);
      reset_pulse(4);
      bench.clear();
      bench.run("ff_trim");
    end else begin
      bench.run(test_name);
    end

    repeat (20) @(negedge clk);
    if (bench.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1);
    end
  end

endmodule
