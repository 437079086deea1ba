// Tests reached from run_latency_test

  task automatic run_latency_test(string name, output bit found);
    found = 1'b0;
  endtask
