// Unit testbench of mvu_issue
module tb_issue;

  import mvu_pkg::*;

  logic clk;
  logic rst_n;
  string test_name;
  int seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Every unit built for the legality tests, the shipped set for the others
  issue_bench #(
      .BuiltUnits   ('1),
      .BuiltMemModes(1'b1)
  ) all_units (
      .clk  (clk),
      .rst_n(rst_n)
  );

  issue_bench #(
      .BuiltUnits(UNITS_BUILT)
  ) shipped (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $display("all units:");
    all_units.dump_state();
    $display("shipped units:");
    shipped.dump_state();
    $fatal(1);
  end

  task automatic reset_pulse(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (all_units.issue_ready || all_units.resp_valid || all_units.disp_valid ||
          all_units.kill_done) begin
        all_units.fail("ready or valid high in reset");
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
      all_units.dispatch_percent = 60;
      all_units.ready_percent = 60;
      shipped.dispatch_percent = 60;
      shipped.ready_percent = 60;
    end

    if (test_name == "unbuilt") begin
      shipped.test_unbuilt();
    end else if (test_name == "reset") begin
      all_units.run(test_name);
      repeat (3) @(negedge clk);
      reset_pulse(4);
      all_units.clear();
      all_units.run("ff_trim");
    end else begin
      all_units.run(test_name);
    end

    repeat (20) @(negedge clk);
    if (all_units.errors == 0 && shipped.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1);
    end
  end

endmodule
