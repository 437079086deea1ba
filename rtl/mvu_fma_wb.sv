// Write-back buffer of the FMA unit: results wait here in order for their
// register file write. The data is kept in two half-group arrays so that no
// single array passes the flow's 4,096-bit limit for plain flop memories.
`include "mvu_assert.svh"

module mvu_fma_wb
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
#(
  parameter  int unsigned DEPTH  = 16,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  push_i,
  input  wb_ctl_t               push_ctl_i,
  input  logic    [GROUP_W-1:0] push_data_i,
  output logic                  valid_o,
  input  logic                  pop_i,
  output wb_ctl_t               head_ctl_o,
  output logic    [GROUP_W-1:0] head_data_o,
  output logic    [ CountW-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned HalfW = GROUP_W / 2;

  wb_ctl_t ctl_q[DEPTH];
  logic [HalfW-1:0] data_low_q[DEPTH];
  logic [HalfW-1:0] data_high_q[DEPTH];
  logic [PtrW-1:0] head_q, tail_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // Entries are data only and are not reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      ctl_q[tail_q] <= push_ctl_i;
      data_low_q[tail_q] <= push_data_i[HalfW-1:0];
      data_high_q[tail_q] <= push_data_i[GROUP_W-1:HalfW];
    end
  end

  assign valid_o = (count_q != '0);
  assign head_ctl_o = ctl_q[head_q];
  assign head_data_o = {data_high_q[head_q], data_low_q[head_q]};
  assign count_o = count_q;

  `MVU_ASSERT_INIT(DepthPowerOfTwo, DEPTH == (1 << PtrW))
  `MVU_ASSERT(NoOverflow, push_i |-> count_q != CountW'(DEPTH) || pop_i, clk_i, rst_ni)
  `MVU_ASSERT(PopOnlyValid, pop_i |-> valid_o, clk_i, rst_ni)

endmodule
