// Permutation tests of tb_top, reached from run_test for names it does not know

  task automatic run_perm_test(string name, output bit found);
    found = 1'b0;
  endtask
