// Oldest-slot-first pick among one resource's requesters, lower index on a tie
`include "mvu_assert.svh"

module mvu_vrf_age_arb
  import mvu_pkg::*;
#(
  parameter int unsigned NUM_REQ = 4
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [NUM_SLOTS-1:0] slot_older_i[NUM_SLOTS],
  input  logic [  NUM_REQ-1:0] bid_i,
  input  logic [   SLOT_W-1:0] slot_i      [  NUM_REQ],
  output logic [  NUM_REQ-1:0] win_o
);

  // q beats r when its slot is older, or when neither slot claims to be older
  // and q has the lower index. Even an inconsistent age matrix then never
  // yields two winners, at worst none.
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      logic beaten;
      beaten = 1'b0;
      for (int q = 0; q < NUM_REQ; q++) begin
        if (q != r && bid_i[q]) begin
          if (slot_older_i[slot_i[r]][slot_i[q]] ||
              (!slot_older_i[slot_i[q]][slot_i[r]] && q < r)) begin
            beaten = 1'b1;
          end
        end
      end
      win_o[r] = bid_i[r] && !beaten;
    end
  end

  `MVU_ASSERT(SingleWinner, $onehot0(win_o), clk_i, rst_ni)
  `MVU_ASSERT(WinnerBid, (win_o & ~bid_i) == '0, clk_i, rst_ni)
  `MVU_ASSERT(NoIdleResource, bid_i != '0 && $onehot(bid_i) |-> win_o == bid_i, clk_i, rst_ni)

endmodule
