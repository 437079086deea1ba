// Tests reached from run_sparse_test

  task automatic run_sparse_test(string name, output bit found);
    found = 1'b0;
  endtask
