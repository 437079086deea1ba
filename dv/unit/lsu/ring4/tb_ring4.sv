// Memory units with the load rings cut to 4 runs and 2 permission ranges
module tb_ring4;
  tb_lsu #(
      .LOAD_RUN_DEPTH  (4),
      .LOAD_ISSUE_DEPTH(4),
      .LOAD_PERM_DEPTH (2)
  ) u_tb ();
endmodule
