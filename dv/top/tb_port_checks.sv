// Concurrent checks on the handshakes and rules seen at the ports of mvu_top
module tb_port_checks
  import mvu_pkg::*;
  import mvu_tb_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic               issue_valid_i,
  input logic               issue_ready_o,
  input issue_req_t         issue_i,
  input logic               kill_i,
  input logic               kill_done_o,
  input logic               resp_valid_o,
  input logic               resp_ready_i,
  input resp_t              resp_o,
  input logic               tlb_req_valid_o,
  input logic               tlb_req_ready_i,
  input tlb_req_t           tlb_req_o,
  input logic               axi_ar_valid_o,
  input logic               axi_ar_ready_i,
  input axi_ar_t            axi_ar_o,
  input logic               axi_r_ready_o,
  input logic               axi_aw_valid_o,
  input logic               axi_aw_ready_i,
  input axi_aw_t            axi_aw_o,
  input logic               axi_w_valid_o,
  input logic               axi_w_ready_i,
  input axi_w_t             axi_w_o,
  input logic               axi_b_ready_o,
  input logic               bus_err_irq_o,
  input logic               idle_o
);

  logic in_kill;
  logic mem_accepted;

  // From the cycle after kill_i through the cycle of kill_done_o
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_kill <= 1'b0;
    else if (kill_done_o) in_kill <= 1'b0;
    else if (kill_i) in_kill <= 1'b1;
  end

  assign mem_accepted = issue_valid_i && issue_ready_o && !kill_i &&
                        (issue_i.insn[6:0] == OP_LOAD_FP || issue_i.insn[6:0] == OP_STORE_FP);

  // Stable payloads while a transfer waits
  resp_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_o && !resp_ready_i |=> resp_valid_o && $stable(resp_o))
    else env.fail("resp_o changed or was withdrawn before its transfer");

  tlb_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tlb_req_valid_o && !tlb_req_ready_i && !kill_i && !in_kill
      |=> tlb_req_valid_o && $stable(tlb_req_o))
    else env.fail("tlb_req_o changed or was withdrawn before its transfer, outside a kill");

  ar_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(axi_ar_o))
    else env.fail("AR changed or was withdrawn before its transfer");

  aw_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(axi_aw_o))
    else env.fail("AW changed or was withdrawn before its transfer");

  w_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(axi_w_o))
    else env.fail("W changed or was withdrawn before its transfer");

  // Outputs while in reset
  reset_outputs: assert property (@(posedge clk_i)
    !rst_ni |-> !issue_ready_o && !resp_valid_o && !tlb_req_valid_o && !axi_ar_valid_o &&
                !axi_r_ready_o && !axi_aw_valid_o && !axi_w_valid_o && !axi_b_ready_o &&
                !kill_done_o && !bus_err_irq_o && idle_o)
    else env.fail("an output is active during reset");

  // Kill protocol
  no_issue_in_kill: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_kill |-> !issue_ready_o)
    else env.fail("issue_ready_o high between kill_i and kill_done_o");

  kill_done_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_done_o |=> !kill_done_o)
    else env.fail("kill_done_o longer than one cycle");

  kill_done_after_kill: assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_done_o |-> in_kill)
    else env.fail("kill_done_o without a kill, or in the cycle of kill_i");

  // Idle falls in the cycle after a vector memory instruction is accepted
  idle_falls: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_accepted |=> !idle_o)
    else env.fail("idle_o high in the cycle after a vector memory instruction was accepted");

  idle_quiet: assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !axi_ar_valid_o && !axi_aw_valid_o && !axi_w_valid_o)
    else env.fail("AXI request while idle_o is high");

endmodule
