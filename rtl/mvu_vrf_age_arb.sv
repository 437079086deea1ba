// Oldest-slot-first pick for several resources, with yield classes
`include "mvu_assert.svh"

module mvu_vrf_age_arb
  import mvu_pkg::*;
#(
  parameter int unsigned NUM_REQ = 4,
  parameter int unsigned NUM_RES = 4
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [NUM_SLOTS-1:0] slot_older_i[NUM_SLOTS],
  input  logic [   SLOT_W-1:0] slot_i      [  NUM_REQ],
  input  logic [  NUM_REQ-1:0] yield_i     [  NUM_RES],
  input  logic [  NUM_REQ-1:0] bid_i       [  NUM_RES],
  output logic [  NUM_REQ-1:0] win_o       [  NUM_RES]
);

  logic [NUM_SLOTS-1:0] older_row [NUM_REQ];
  logic [  NUM_REQ-1:0] age_beaten[NUM_REQ];
  logic [  NUM_REQ-1:0] beaten_by [NUM_RES] [NUM_REQ];

  // Requester order by age, lower index when neither slot claims to be older.
  // Even an inconsistent age matrix then never gives two winners, at worst
  // none.
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      older_row[r] = slot_older_i[slot_i[r]];
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int q = 0; q < NUM_REQ; q++) begin
        age_beaten[r][q] = (q != r) &&
            (older_row[r][slot_i[q]] || (!older_row[q][slot_i[r]] && q < r));
      end
    end
  end

  // Winners per resource
  always_comb begin
    for (int res = 0; res < NUM_RES; res++) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        for (int q = 0; q < NUM_REQ; q++) begin
          beaten_by[res][r][q] = (q != r) && ((yield_i[res][r] && !yield_i[res][q]) ||
              (yield_i[res][r] == yield_i[res][q] && age_beaten[r][q]));
        end
        win_o[res][r] = bid_i[res][r] && (bid_i[res] & beaten_by[res][r]) == '0;
      end
    end
  end

  for (genvar res = 0; res < NUM_RES; res++) begin : g_check
    `MVU_ASSERT(SingleWinner, $onehot0(win_o[res]), clk_i, rst_ni)
    `MVU_ASSERT(WinnerBid, (win_o[res] & ~bid_i[res]) == '0, clk_i, rst_ni)
    `MVU_ASSERT(NoIdleResource, $onehot(bid_i[res]) |-> win_o[res] == bid_i[res], clk_i, rst_ni)
  end

endmodule
