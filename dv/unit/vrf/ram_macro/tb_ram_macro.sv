// RAM wrapper testbench on the macro body and the macro's simulation model
module tb_ram_macro;
  tb_ram u_tb ();
endmodule
