// Bank rules of the register file's operand and write arbiters
`include "mvu_formal.svh"

// A requester q beats r for a bank when r yields and q does not, or when
// both are in the same yield class and q's slot is older, or the slots are
// the same and q has the lower index. The checks below hold the arbiters to
// that order: one read and one write per bank, no bank idle while someone
// bids for it, and a bid that nobody beats granted in the cycle it is made.
// A waiting bid therefore loses each cycle to a bid that beats it.
module mvu_vrf_read_arb_check
  import mvu_pkg::*;
#(
  localparam int unsigned NumOpnds = 3
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic [  NUM_SLOTS-1:0] slot_older_i[NUM_SLOTS],
  input logic [     SLOT_W-1:0] slot_i      [   NUM_RQ],
  input logic [   NumOpnds-1:0] need_i      [   NUM_RQ],
  input logic [   NumOpnds-1:0] yield_i     [   NUM_RQ],
  input logic [GROUP_IDX_W-1:0] group_i     [   NUM_RQ][NumOpnds],
  input logic [   NumOpnds-1:0] grant_o     [   NUM_RQ],
  input logic [  NUM_BANKS-1:0] rd_en_o,
  input logic [BANK_ADDR_W-1:0] rd_addr_o   [NUM_BANKS]
);

  // A requester yields on a bank when any operand it needs there yields
  logic [NUM_RQ-1:0] yields[NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      yields[bank] = '0;
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        for (int opnd = 0; opnd < NumOpnds; opnd++) begin
          yields[bank][rq] |= need_i[rq][opnd] && yield_i[rq][opnd] &&
              bank_of(group_i[rq][opnd]) == BANK_IDX_W'(bank);
        end
      end
    end
  end

  function automatic logic beats(input int unsigned bank, input int unsigned q, input int unsigned r);
    if (yields[bank][r] != yields[bank][q]) return yields[bank][r];
    if (slot_i[q] != slot_i[r]) return slot_older_i[slot_i[r]][slot_i[q]];
    return q < r;
  endfunction

  // Bids and grants per bank
  logic [NUM_RQ-1:0] bids[NUM_BANKS];
  logic [NUM_RQ-1:0] granted[NUM_BANKS];
  logic [NUM_RQ-1:0] unbeaten[NUM_BANKS];
  logic [NUM_BANKS-1:0] group_split, address_wrong, served_twice, idle, passed_over, missed;
  logic [NUM_BANKS-1:0] oldest_missed;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [GROUP_IDX_W-1:0] read_group;
      logic read_seen;
      bids[bank] = '0;
      granted[bank] = '0;
      group_split[bank] = 1'b0;
      address_wrong[bank] = 1'b0;
      read_group = '0;
      read_seen = 1'b0;

      // Every grant of the bank is served by its one read
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        for (int opnd = 0; opnd < NumOpnds; opnd++) begin
          if (bank_of(group_i[rq][opnd]) == BANK_IDX_W'(bank)) begin
            bids[bank][rq] |= need_i[rq][opnd];
            if (grant_o[rq][opnd]) begin
              granted[bank][rq] = 1'b1;
              group_split[bank] |= read_seen && group_i[rq][opnd] != read_group;
              address_wrong[bank] |= !rd_en_o[bank] ||
                  rd_addr_o[bank] != bank_addr_of(group_i[rq][opnd]);
              read_group = group_i[rq][opnd];
              read_seen = 1'b1;
            end
          end
        end
      end

      unbeaten[bank] = '0;
      passed_over[bank] = 1'b0;
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        unbeaten[bank][rq] = bids[bank][rq];
        for (int other = 0; other < NUM_RQ; other++) begin
          if (other != rq && bids[bank][other] && beats(bank, other, rq)) begin
            unbeaten[bank][rq] = 1'b0;
            if (granted[bank][rq]) passed_over[bank] = 1'b1;
          end
        end
      end

      served_twice[bank] = (granted[bank] & (granted[bank] - 1'b1)) != '0;
      idle[bank] = bids[bank] != '0 && granted[bank] == '0;
      missed[bank] = (unbeaten[bank] & ~granted[bank]) != '0;

      // The oldest bid by age alone, which may wait only while it yields
      // and another bid does not
      oldest_missed[bank] = 1'b0;
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        logic older_bid;
        older_bid = 1'b0;
        for (int other = 0; other < NUM_RQ; other++) begin
          if (other != rq && bids[bank][other]) begin
            older_bid |= (slot_i[other] != slot_i[rq]) ? slot_older_i[slot_i[rq]][slot_i[other]] :
                other < rq;
          end
        end
        oldest_missed[bank] |= bids[bank][rq] && !older_bid && !granted[bank][rq] &&
            (!yields[bank][rq] || (bids[bank] & ~yields[bank]) == '0);
      end
    end
  end

  // Grants
  logic [NUM_RQ-1:0] unasked;

  always_comb begin
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      unasked[rq] = (grant_o[rq] & ~need_i[rq]) != '0;
    end
  end

  `MVU_PROVE(ReadGrantOnlyAsked, 1'b1, unasked == '0, clk_i, rst_ni)
  `MVU_PROVE(OneReadPerBank, 1'b1, served_twice == '0 && group_split == '0, clk_i, rst_ni)
  `MVU_PROVE(ReadAddressOfGrant, 1'b1, address_wrong == '0, clk_i, rst_ni)
  `MVU_PROVE(ReadBankNeverIdle, 1'b1, idle == '0, clk_i, rst_ni)
  `MVU_PROVE(ReadOldestFirst, 1'b1, passed_over == '0, clk_i, rst_ni)
  `MVU_PROVE(ReadUnbeatenGranted, 1'b1, missed == '0, clk_i, rst_ni)
  `MVU_PROVE(ReadOldestGranted, 1'b1, oldest_missed == '0, clk_i, rst_ni)

  // The ages of the bidders' slots form a strict order, as mvu_seq keeps them
  logic [NUM_RQ-1:0] bidding;
  logic age_order_broken;

  always_comb begin
    age_order_broken = 1'b0;
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      bidding[rq] = need_i[rq] != '0;
    end
    for (int q = 0; q < NUM_RQ; q++) begin
      for (int r = 0; r < NUM_RQ; r++) begin
        if (bidding[q] && bidding[r]) begin
          age_order_broken |= (slot_i[q] == slot_i[r]) ? slot_older_i[slot_i[q]][slot_i[r]] :
              slot_older_i[slot_i[q]][slot_i[r]] == slot_older_i[slot_i[r]][slot_i[q]];
        end
        for (int s = 0; s < NUM_RQ; s++) begin
          age_order_broken |= bidding[q] && bidding[r] && bidding[s] &&
              slot_older_i[slot_i[q]][slot_i[r]] &&
              slot_older_i[slot_i[r]][slot_i[s]] && !slot_older_i[slot_i[q]][slot_i[s]];
        end
      end
    end
  end

  `MVU_ASSUME(ReadAgesOrdered, 1'b1, !age_order_broken, clk_i, rst_ni)

  // Each requester asks one group of a bank at a time, as its collector does
  logic group_mixed;

  always_comb begin
    group_mixed = 1'b0;
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      for (int a = 0; a < NumOpnds; a++) begin
        for (int b = 0; b < NumOpnds; b++) begin
          group_mixed |= need_i[rq][a] && need_i[rq][b] &&
              bank_of(group_i[rq][a]) == bank_of(group_i[rq][b]) && group_i[rq][a] != group_i[rq][b];
        end
      end
    end
  end

  `MVU_ASSUME(ReadOneGroupPerBank, 1'b1, !group_mixed, clk_i, rst_ni)

  `MVU_WITNESS(ReadYieldLoses, yields[0][RQ_FMA] && bids[0][RQ_FMA] && granted[0] != '0 &&
               !granted[0][RQ_FMA], clk_i, rst_ni)
  `MVU_WITNESS(ReadSharedByTwoOperands, grant_o[RQ_FMA] == 3'b111, clk_i, rst_ni)

endmodule

module mvu_vrf_write_arb_check
  import mvu_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   active_i,
  input logic [  NUM_SLOTS-1:0] slot_older_i   [NUM_SLOTS],
  input logic [     NUM_WP-1:0] wr_valid_i,
  input logic [     NUM_WP-1:0] wr_ready_o,
  input wr_req_t                wr_i           [   NUM_WP],
  input wr_done_t               wr_done_o      [   NUM_WP],
  input logic [  NUM_BANKS-1:0] bank_wr_en_o,
  input logic [GROUP_IDX_W-1:0] bank_wr_group_o[NUM_BANKS]
);

  function automatic logic beats(input int unsigned q, input int unsigned r);
    if (wr_i[q].slot != wr_i[r].slot) return slot_older_i[wr_i[r].slot][wr_i[q].slot];
    return q < r;
  endfunction

  logic [NUM_WP-1:0] bids[NUM_BANKS];
  logic [NUM_WP-1:0] taken[NUM_BANKS];
  logic [NUM_BANKS-1:0] served_twice, group_wrong, idle, passed_over, missed, oldest_missed;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      group_wrong[bank] = 1'b0;
      passed_over[bank] = 1'b0;
      missed[bank] = 1'b0;
      for (int wp = 0; wp < NUM_WP; wp++) begin
        bids[bank][wp] = active_i && wr_valid_i[wp] && bank_of(wr_i[wp].group) == BANK_IDX_W'(bank);
        taken[bank][wp] = wr_ready_o[wp] && bank_of(wr_i[wp].group) == BANK_IDX_W'(bank);
        group_wrong[bank] |= taken[bank][wp] &&
            (!bank_wr_en_o[bank] || bank_wr_group_o[bank] != wr_i[wp].group);
      end
      for (int wp = 0; wp < NUM_WP; wp++) begin
        logic beaten;
        beaten = 1'b0;
        for (int other = 0; other < NUM_WP; other++) begin
          if (other != wp && bids[bank][other] && beats(other, wp)) beaten = 1'b1;
        end
        passed_over[bank] |= taken[bank][wp] && beaten;
        missed[bank] |= bids[bank][wp] && !beaten && !taken[bank][wp];
      end

      // No write yields, so the oldest write of the bank never waits
      oldest_missed[bank] = 1'b0;
      for (int wp = 0; wp < NUM_WP; wp++) begin
        logic older_bid;
        older_bid = 1'b0;
        for (int other = 0; other < NUM_WP; other++) begin
          if (other != wp && bids[bank][other]) begin
            older_bid |= (wr_i[other].slot != wr_i[wp].slot) ?
                slot_older_i[wr_i[wp].slot][wr_i[other].slot] : other < wp;
          end
        end
        oldest_missed[bank] |= bids[bank][wp] && !older_bid && !taken[bank][wp];
      end
      served_twice[bank] = (taken[bank] & (taken[bank] - 1'b1)) != '0;
      idle[bank] = bids[bank] != '0 && taken[bank] == '0;
      group_wrong[bank] |= bank_wr_en_o[bank] && taken[bank] == '0;
    end
  end

  logic [NUM_WP-1:0] report_wrong;

  always_comb begin
    for (int wp = 0; wp < NUM_WP; wp++) begin
      report_wrong[wp] = (wr_ready_o[wp] && !(wr_valid_i[wp] && active_i)) ||
          wr_done_o[wp].valid != wr_ready_o[wp] ||
          (wr_ready_o[wp] && (wr_done_o[wp].slot != wr_i[wp].slot ||
                              wr_done_o[wp].group != wr_i[wp].group ||
                              wr_done_o[wp].last != wr_i[wp].last));
    end
  end

  `MVU_PROVE(WriteTakenOnlyValid, 1'b1, report_wrong == '0, clk_i, rst_ni)
  `MVU_PROVE(OneWritePerBank, 1'b1, served_twice == '0 && group_wrong == '0, clk_i, rst_ni)
  `MVU_PROVE(WriteBankNeverIdle, 1'b1, idle == '0, clk_i, rst_ni)
  `MVU_PROVE(WriteOldestFirst, 1'b1, passed_over == '0, clk_i, rst_ni)
  `MVU_PROVE(WriteUnbeatenTaken, 1'b1, missed == '0, clk_i, rst_ni)
  `MVU_PROVE(WriteOldestTaken, 1'b1, oldest_missed == '0, clk_i, rst_ni)

  logic [NUM_WP-1:0] bidding;
  logic age_order_broken;

  always_comb begin
    age_order_broken = 1'b0;
    bidding = active_i ? wr_valid_i : '0;
    for (int q = 0; q < NUM_WP; q++) begin
      for (int r = 0; r < NUM_WP; r++) begin
        if (bidding[q] && bidding[r]) begin
          age_order_broken |= (wr_i[q].slot == wr_i[r].slot) ? slot_older_i[wr_i[q].slot][wr_i[r].slot] :
              slot_older_i[wr_i[q].slot][wr_i[r].slot] == slot_older_i[wr_i[r].slot][wr_i[q].slot];
        end
        for (int s = 0; s < NUM_WP; s++) begin
          age_order_broken |= bidding[q] && bidding[r] && bidding[s] &&
              slot_older_i[wr_i[q].slot][wr_i[r].slot] &&
              slot_older_i[wr_i[r].slot][wr_i[s].slot] &&
              !slot_older_i[wr_i[q].slot][wr_i[s].slot];
        end
      end
    end
  end

  `MVU_ASSUME(WriteAgesOrdered, 1'b1, !age_order_broken, clk_i, rst_ni)

  `MVU_WITNESS(WriteWaitsForOlder, wr_valid_i[WP_LSD] && !wr_ready_o[WP_LSD] && bank_wr_en_o != '0,
               clk_i, rst_ni)

endmodule
