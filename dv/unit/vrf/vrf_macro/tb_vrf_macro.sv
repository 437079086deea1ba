// Register file testbench with the banks on the macro body of the RAM wrapper
module tb_vrf_macro;
  tb_vrf u_tb ();
endmodule
