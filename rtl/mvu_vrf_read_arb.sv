// Operand arbiter that gives every bank to the oldest slot among the requesters
// still needing a read from it, one read per bank per cycle. A bid that yields
// takes its bank only when no other requester bids for it. All operands of a
// requester that name its bid group share the one read.
`include "mvu_assert.svh"

module mvu_vrf_read_arb
  import mvu_pkg::*;
#(
  localparam int unsigned NumOpnds = 3
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [  NUM_SLOTS-1:0] slot_older_i[NUM_SLOTS],
  input  logic [     SLOT_W-1:0] slot_i      [   NUM_RQ],
  input  logic [   NumOpnds-1:0] need_i      [   NUM_RQ],
  input  logic [   NumOpnds-1:0] yield_i     [   NUM_RQ],
  input  logic [GROUP_IDX_W-1:0] group_i     [   NUM_RQ][NumOpnds],
  output logic [   NumOpnds-1:0] grant_o     [   NUM_RQ],
  output logic [  NUM_BANKS-1:0] rd_en_o,
  output logic [BANK_ADDR_W-1:0] rd_addr_o   [NUM_BANKS]
);

  logic [ BANK_IDX_W-1:0] opnd_bank [   NUM_RQ] [NumOpnds];
  logic [     NUM_RQ-1:0] wanted    [NUM_BANKS];
  logic [     NUM_RQ-1:0] yield_bank[NUM_BANKS];
  logic [GROUP_IDX_W-1:0] bid_group [NUM_BANKS] [  NUM_RQ];
  logic [     NUM_RQ-1:0] win       [NUM_BANKS];
  logic [GROUP_IDX_W-1:0] read_group[NUM_BANKS];

  for (genvar rq = 0; rq < NUM_RQ; rq++) begin : g_rq
    for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
      assign opnd_bank[rq][opnd] = bank_of(group_i[rq][opnd]);
    end
  end

  // Bids per bank and requester
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wanted[bank] = '0;
      yield_bank[bank] = '0;
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        bid_group[bank][rq] = '0;
        for (int opnd = NumOpnds - 1; opnd >= 0; opnd--) begin
          if (need_i[rq][opnd] && opnd_bank[rq][opnd] == BANK_IDX_W'(bank)) begin
            wanted[bank][rq] = 1'b1;
            bid_group[bank][rq] = group_i[rq][opnd];
            yield_bank[bank][rq] |= yield_i[rq][opnd];
          end
        end
      end
    end
  end

  mvu_vrf_age_arb #(
    .NUM_REQ(NUM_RQ),
    .NUM_RES(NUM_BANKS)
  ) u_age_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_older_i(slot_older_i),
    .slot_i      (slot_i),
    .yield_i     (yield_bank),
    .bid_i       (wanted),
    .win_o       (win)
  );

  // Bank addresses
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      read_group[bank] = '0;
      for (int rq = 0; rq < NUM_RQ; rq++) begin
        read_group[bank] |= win[bank][rq] ? bid_group[bank][rq] : '0;
      end
      rd_en_o[bank]   = win[bank] != '0;
      rd_addr_o[bank] = bank_addr_of(read_group[bank]);
    end
  end

  // Operands served by the grant. The requester's own bid group is compared,
  // which equals the read group whenever it wins.
  always_comb begin
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      for (int opnd = 0; opnd < NumOpnds; opnd++) begin
        grant_o[rq][opnd] = need_i[rq][opnd] && win[opnd_bank[rq][opnd]][rq] &&
            group_i[rq][opnd] == bid_group[opnd_bank[rq][opnd]][rq];
      end
    end
  end

  for (genvar rq = 0; rq < NUM_RQ; rq++) begin : g_check
    `MVU_ASSERT(GrantOnlyNeeded, (grant_o[rq] & ~need_i[rq]) == '0, clk_i, rst_ni)
    for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
      `MVU_ASSERT(OneGroupPerBank,
                  need_i[rq][opnd] |-> group_i[rq][opnd] == bid_group[opnd_bank[rq][opnd]][rq],
                  clk_i, rst_ni)
    end
  end

endmodule
