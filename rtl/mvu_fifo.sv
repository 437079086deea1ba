// Synchronous FIFO with valid/ready on both sides
`include "mvu_assert.svh"

module mvu_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter type data_t = logic,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              flush_i,
  input  logic              push_valid_i,
  output logic              push_ready_o,
  input  data_t             push_data_i,
  output logic              pop_valid_o,
  input  logic              pop_ready_i,
  output data_t             pop_data_o,
  output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  data_t storage_q[DEPTH];
  logic [PtrW-1:0] head_d, head_q;
  logic [PtrW-1:0] tail_d, tail_q;
  logic [CountW-1:0] count_d, count_q;
  logic push, pop;

  assign push_ready_o = (count_q != CountW'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = storage_q[head_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_q;
    if (flush_i) begin
      head_d = '0;
      tail_d = '0;
      count_d = '0;
    end else begin
      if (push) begin
        tail_d = next_ptr(tail_q);
      end
      if (pop) begin
        head_d = next_ptr(head_q);
      end
      count_d = count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
    end
  end

  // Storage, not reset
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage_q[tail_q] <= push_data_i;
    end
  end

  `MVU_ASSERT_INIT(DepthNonZero, DEPTH > 0)
  `MVU_ASSERT(NoOverflow, push_valid_i && !push_ready_o |-> !push, clk_i, rst_ni)
  `MVU_ASSERT(CountInRange, count_q <= CountW'(DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(PopOnlyValid, pop_ready_i && !pop_valid_o |-> !pop, clk_i, rst_ni)

endmodule
