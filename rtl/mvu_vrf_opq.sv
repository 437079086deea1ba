// Operand queue of one requester. A flush marks the beats of flushed slots
// dead in place; a dead beat at the head is dropped without being presented.
`include "mvu_assert.svh"

module mvu_vrf_opq
  import mvu_pkg::*;
#(
  parameter  int unsigned DEPTH  = 3,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  flush_t              flush_i,
  input  logic                push_i,
  input  opnd_t               push_data_i,
  output logic                pop_valid_o,
  input  logic                pop_ready_i,
  output opnd_t               pop_data_o,
  output logic   [CountW-1:0] count_next_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  opnd_t storage_q[DEPTH];
  logic [DEPTH-1:0] dead_d, dead_q;
  logic [PtrW-1:0] head_d, head_q;
  logic [PtrW-1:0] tail_d, tail_q;
  logic [CountW-1:0] count_d, count_q;
  logic head_dead;
  logic pop;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_dead = dead_q[head_q];
  assign pop_valid_o = count_q != '0 && !head_dead;
  assign pop_data_o = storage_q[head_q];
  assign pop = count_q != '0 && (head_dead || pop_ready_i);

  always_comb begin
    head_d  = pop ? next_ptr(head_q) : head_q;
    tail_d  = push_i ? next_ptr(tail_q) : tail_q;
    count_d = count_q + CountW'(push_i) - CountW'(pop);

    // Dead marks
    for (int entry = 0; entry < DEPTH; entry++) begin
      dead_d[entry] = dead_q[entry] || (flush_i.valid && flush_i.slots[storage_q[entry].slot]);
    end
    if (push_i) begin
      dead_d[tail_q] = 1'b0;
    end
  end

  assign count_next_o = count_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      dead_q  <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      dead_q  <= dead_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[tail_q] <= push_data_i;
    end
  end

  `MVU_ASSERT_INIT(DepthNonZero, DEPTH > 0)
  `MVU_ASSERT(NoOverflow, push_i |-> count_q != CountW'(DEPTH) || pop, clk_i, rst_ni)
  `MVU_ASSERT(DeadOnlyFlushed, pop_valid_o |-> !dead_q[head_q], clk_i, rst_ni)
  `MVU_ASSERT(PushNotFlushed, push_i && flush_i.valid |-> !flush_i.slots[push_data_i.slot], clk_i,
              rst_ni)

endmodule
