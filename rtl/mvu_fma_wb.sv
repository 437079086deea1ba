// Write-back buffer of the FMA unit in a 1R1W RAM
`include "mvu_assert.svh"

module mvu_fma_wb
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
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
  localparam int unsigned CtlW = $bits(wb_ctl_t);
  localparam int unsigned EntryW = GROUP_W + CtlW;

  logic [PtrW-1:0] head_q, tail_q;
  logic [CountW-1:0] count_q;
  logic head_loaded_q;
  logic [CountW-1:0] stored;
  logic read;
  logic [EntryW-1:0] head_entry;

  // Stored entries after the pop
  assign stored = count_q - CountW'(pop_i);
  assign read   = (stored != '0) && (pop_i || !head_loaded_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      head_loaded_q <= 1'b0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
      head_loaded_q <= read || (head_loaded_q && !pop_i);
    end
  end

  // The RAM output register holds the head entry, and a pop reads the next
  // one so the buffer drains one entry per cycle. An entry is readable from
  // the cycle after its push.
  mvu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(EntryW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (read),
      .rd_addr_i(head_q + PtrW'(pop_i)),
      .rd_data_o(head_entry),
      .wr_en_i  (push_i),
      .wr_addr_i(tail_q),
      .wr_data_i({push_ctl_i, push_data_i}),
      .wr_mask_i('1)
  );

  assign valid_o = head_loaded_q;
  assign head_ctl_o = head_entry[EntryW-1:GROUP_W];
  assign head_data_o = head_entry[GROUP_W-1:0];
  assign count_o = count_q;

  `MVU_ASSERT_INIT(DepthPowerOfTwo, DEPTH == (1 << PtrW))
  `MVU_ASSERT(NoOverflow, push_i |-> count_q != CountW'(DEPTH) || pop_i, clk_i, rst_ni)
  `MVU_ASSERT(PopOnlyValid, pop_i |-> valid_o, clk_i, rst_ni)
  `MVU_ASSERT(LoadedHasEntry, head_loaded_q |-> count_q != '0, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(HeadKnown, valid_o ? head_ctl_o : '0, clk_i, rst_ni)

endmodule
