// Skid register that gives a unit input a registered ready
`include "mvu_assert.svh"

module mvu_lsu_data_skid #(
    parameter type data_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o,

    // Drop output as if taken
    input logic drop_i,

    output logic full_o
);

  logic ready_q, full_q, full_d, take;
  data_t data_q;

  assign take = in_valid_i && ready_q;
  assign out_valid_o = full_q || take;
  assign out_data_o = full_q ? data_q : in_data_i;
  assign full_d = out_valid_o && !out_ready_i && !drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      full_q  <= 1'b0;
    end else begin
      ready_q <= !full_d;
      full_q  <= full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!full_q) begin
      data_q <= in_data_i;
    end
  end

  assign in_ready_o = ready_q;
  assign full_o = full_q;

  `MVU_ASSERT(NoTakeWhileFull, full_q |-> !ready_q, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(HeldStable, out_valid_o && full_q, out_ready_i || drop_i, out_data_o, clk_i,
                     rst_ni)

endmodule
