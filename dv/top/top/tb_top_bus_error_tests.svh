// Bus-error interrupt under error responses released back to back, reached
// from run_bus_error_test

  // ------------------------------------------------------------------
  // Interrupt watch

  // The expected level and address follow the interface rules for every
  // error response at the ports, and the next cycle is checked against
  // them. Sampled at the falling edge, where the handshakes of the coming
  // rising edge have settled.
  bit                 irq_watch;
  bit                 irq_expected;
  logic [PADDR_W-1:0] irq_addresses[$];
  int                 error_responses;
  int                 errors_while_high;
  int                 errors_with_clear;
  int                 irq_drops;

  function automatic string address_list(logic [PADDR_W-1:0] addresses[$]);
    /*verilator no_inline_task*/
    string text = "";
    foreach (addresses[k]) text = {text, k > 0 ? " or " : "", $sformatf("%h", addresses[k])};
    return text;
  endfunction

  always @(negedge clk) begin
    logic [PADDR_W-1:0] errors[$];

    errors.delete();
    if (!rst_n || !irq_watch) begin
      irq_expected = 1'b0;
      irq_addresses.delete();
    end else begin
      if (bus_err_irq != irq_expected)
        env.fail($sformatf("bus_err_irq_o is %0d, expected %0d", bus_err_irq, irq_expected));
      else if (irq_expected && !(bus_err_addr inside {irq_addresses}))
        env.fail($sformatf("bus_err_addr_o is %h, expected %s", bus_err_addr,
                           address_list(irq_addresses)));

      if (r_valid && r_ready && r.resp != AXI_RESP_OKAY)
        errors.push_back(u_mem.reads[u_mem.r_index_q].addr);
      if (b_valid && b_ready && b.resp != AXI_RESP_OKAY) errors.push_back(u_mem.b_addr_q);
      error_responses += errors.size();
      if (errors.size() > 0 && bus_err_irq) errors_while_high++;
      if (errors.size() > 0 && bus_err_clear) errors_with_clear++;

      // A new error is recorded when the interrupt is low or being cleared,
      // and is lost otherwise
      if (errors.size() > 0 && (!irq_expected || bus_err_clear)) begin
        irq_expected = 1'b1;
        irq_addresses = errors;
      end else if (bus_err_clear) begin
        irq_expected = 1'b0;
        irq_addresses.delete();
        irq_drops++;
      end
    end
  end

  // ------------------------------------------------------------------
  // Held responses

  // Every write burst gets an error B and every read burst an error R beat.
  // The B and R channels stay silent until the given number of bursts is
  // waiting, and are then opened with no gaps, so the errors are transferred
  // in consecutive cycles. The core clears the interrupt in the cycle after
  // it sees it high and every second cycle after that, so the second error
  // meets the interrupt high and the third meets the clear.
  task automatic hold_errors();
    /*verilator no_inline_task*/
    env.b_err_pct = 100;
    env.r_err_pct = 100;
    env.b_gap_pct = 100;
    env.r_gap_pct = 100;
    env.bus_clear_pct = 0;
  endtask

  task automatic release_errors(string label, int writes, int reads);
    /*verilator no_inline_task*/
    int held = 0;
    int still = 0;
    int waited = 0;
    int first_error = error_responses;
    int first_high = errors_while_high;
    int first_clear = errors_with_clear;

    // A design may hold a burst back behind an older access of the other
    // kind, so the channels also open once nothing new has come for 300
    // cycles
    while (!env.failed && (u_mem.writes.size() < writes || u_mem.reads.size() < reads) &&
           still < 300) begin
      @(negedge clk);
      if (u_mem.writes.size() + u_mem.reads.size() == held) still++;
      else still = 0;
      held = u_mem.writes.size() + u_mem.reads.size();
    end
    env.note($sformatf("%s: %0d write bursts and %0d read bursts held", label,
                       u_mem.writes.size(), u_mem.reads.size()));

    env.bus_clear_pct = 100;
    env.b_gap_pct = 0;
    env.r_gap_pct = 0;

    // Error kinds are drawn at AR and at the W burst, so the traffic after
    // the round's own bursts is clean again
    while (!env.failed && (error_responses - first_error < writes + reads || irq_expected ||
                           bus_err_irq)) begin
      @(negedge clk);
      if (++waited == 5000)
        env.fail($sformatf("%s: %0d error responses of %0d after %0d cycles", label,
                           error_responses - first_error, writes + reads, waited));
    end
    env.b_err_pct = 0;
    env.r_err_pct = 0;
    env.bus_clear_pct = 5;
    env.b_gap_pct = 15;
    env.r_gap_pct = 15;

    env.note($sformatf("%s: %0d error responses, %0d while the interrupt was high, %0d in a clear cycle",
                       label, error_responses - first_error, errors_while_high - first_high,
                       errors_with_clear - first_clear));
    if (errors_while_high == first_high)
      env.fail($sformatf("%s: no error response met the interrupt high", label));
    if (errors_with_clear == first_clear)
      env.fail($sformatf("%s: no error response met a clear", label));
  endtask

  // Stores and loads of 32 bytes, each in a line of its own
  function automatic void add_stores(int count, bit [63:0] base);
    /*verilator no_inline_task*/
    for (int k = 0; k < count; k++) env.add(vstore(64, 1 + k % 24, base + 64'(k * 64)));
  endfunction

  function automatic void add_loads(int count, bit [63:0] base);
    /*verilator no_inline_task*/
    for (int k = 0; k < count; k++) env.add(vload(64, 8 + k, base + 64'(k * 64)));
  endfunction

  task automatic test_bus_error_irq();
    /*verilator no_inline_task*/
    prologue();
    env.mem_lat_min = 1;
    env.mem_lat_max = 4;
    env.aw_ready_pct = 100;
    env.w_ready_pct = 100;
    env.ar_ready_pct = 100;
    set_config(4, 64, 0);
    run_program();
    irq_watch = 1'b1;

    // Write errors alone, then read errors alone, then both
    hold_errors();
    add_stores(12, VA_DATA + 64'h4000);
    release_errors("write errors", 12, 0);
    run_program();

    hold_errors();
    add_loads(6, VA_DATA + 64'h6000);
    release_errors("read errors", 0, 6);
    run_program();

    hold_errors();
    add_stores(8, VA_DATA + 64'h8000);
    add_loads(6, VA_DATA + 64'hA000);
    release_errors("read and write errors", 8, 6);
    run_program();

    add_check();
    finish();
    env.note($sformatf("bus-error interrupt: %0d error responses, %0d while high, %0d in a clear cycle, %0d drops",
                       error_responses, errors_while_high, errors_with_clear, irq_drops));
  endtask

  // ------------------------------------------------------------------

  task automatic run_bus_error_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "bus_error_irq": test_bus_error_irq();
      default: found = 1'b0;
    endcase
  endtask
