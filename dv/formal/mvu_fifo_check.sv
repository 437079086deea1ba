// Reference queue beside mvu_fifo: every pushed item pops once, in order
`include "mvu_formal.svh"

module mvu_fifo_check #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              push_valid_i,
    input logic              push_ready_o,
    input logic [ WIDTH-1:0] push_data_i,
    input logic              pop_valid_o,
    input logic              pop_ready_i,
    input logic [ WIDTH-1:0] pop_data_o,
    input logic [CountW-1:0] count_o
);

  typedef logic [WIDTH-1:0] data_t;

  // Shift queue, oldest item in entry 0
  data_t items_q[DEPTH];
  data_t items_d[DEPTH];
  logic [CountW-1:0] held_q, held_d;
  logic push, pop;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  always_comb begin
    items_d = items_q;
    held_d  = held_q;
    if (pop) begin
      for (int index = 0; index + 1 < DEPTH; index++) begin
        items_d[index] = items_q[index+1];
      end
      held_d = held_d - 1'b1;
    end
    if (push) begin
      items_d[held_d] = push_data_i;
      held_d = held_d + 1'b1;
    end
    if (flush_i) begin
      held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    items_q <= items_d;
  end

  `MVU_PROVE(FifoCount, 1'b1, count_o == held_q, clk_i, rst_ni)
  `MVU_PROVE(FifoPopValid, 1'b1, pop_valid_o == (held_q != '0), clk_i, rst_ni)
  `MVU_PROVE(FifoPushReady, 1'b1, push_ready_o == (held_q != CountW'(DEPTH)), clk_i, rst_ni)
  `MVU_WITNESS(FifoFills, !push_ready_o && pop_ready_i, clk_i, rst_ni)
  `MVU_WITNESS(FifoFlushedWithItems, flush_i && held_q > CountW'(1), clk_i, rst_ni)

  `MVU_PROVE(FifoPopOldest, pop_valid_o, pop_data_o == items_q[0], clk_i, rst_ni)

endmodule
