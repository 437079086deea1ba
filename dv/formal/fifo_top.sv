// Proof harness of mvu_fifo with a narrow item
module fifo_top #(
    parameter int unsigned DEPTH = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       push_valid_i,
    input logic [1:0] push_data_i,
    input logic       pop_ready_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic started_q = 1'b0;
  logic push_ready, pop_valid;
  logic [1:0] pop_data;
  logic [CountW-1:0] count;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) start_in_reset: assume (!rst_ni);
  end

  mvu_fifo #(
      .DEPTH (DEPTH),
      .data_t(logic [1:0])
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

endmodule
