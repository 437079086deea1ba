// Placeholder, replaced by the engine
`include "mvu_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
module mvu_perm_mask
  import mvu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic  disp_valid_i,
  output logic  disp_ready_o,
  input  disp_t disp_i,

  output logic    rq_valid_o,
  input  logic    rq_ready_i,
  output op_req_t rq_o,
  input  logic    opnd_valid_i,
  output logic    opnd_ready_o,
  input  opnd_t   opnd_i,

  output logic    wr_valid_o,
  input  logic    wr_ready_i,
  output wr_req_t wr_o,

  output logic cpl_valid_o,
  output cpl_t cpl_o,

  // No instruction held and no request, operand or write outstanding
  output logic idle_o
);

  assign disp_ready_o = 1'b0;
  assign rq_valid_o = 1'b0;
  assign rq_o = '0;
  assign opnd_ready_o = 1'b1;
  assign wr_valid_o = 1'b0;
  assign wr_o = '0;
  assign cpl_valid_o = 1'b0;
  assign cpl_o = '0;
  assign idle_o = 1'b1;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
