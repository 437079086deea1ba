// One lane slice of the register file: four 1R1W banks of 64-bit lane words
`include "mvu_assert.svh"

module mvu_vrf_lane
  import mvu_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [  NUM_BANKS-1:0] rd_en_i,
  input  logic [BANK_ADDR_W-1:0] rd_addr_i[NUM_BANKS],
  output logic [     LANE_W-1:0] rd_data_o[NUM_BANKS],
  input  logic [  NUM_BANKS-1:0] wr_en_i,
  input  logic [BANK_ADDR_W-1:0] wr_addr_i[NUM_BANKS],
  input  logic [     LANE_W-1:0] wr_data_i[NUM_BANKS],
  input  logic [     LANE_W-1:0] wr_mask_i[NUM_BANKS]
);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mvu_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(LANE_W)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i[bank]),
      .rd_addr_i(rd_addr_i[bank]),
      .rd_data_o(rd_data_o[bank]),
      .wr_en_i  (wr_en_i[bank]),
      .wr_addr_i(wr_addr_i[bank]),
      .wr_data_i(wr_data_i[bank]),
      .wr_mask_i(wr_mask_i[bank])
    );

    `MVU_ASSERT_KNOWN(ReadEnableKnown, rd_en_i[bank], clk_i, rst_ni)
    `MVU_ASSERT_KNOWN(WriteEnableKnown, wr_en_i[bank], clk_i, rst_ni)
    `MVU_ASSERT(ReadAddressKnown, rd_en_i[bank] |-> !$isunknown(rd_addr_i[bank]), clk_i, rst_ni)
    `MVU_ASSERT(WriteAddressKnown, wr_en_i[bank] |-> !$isunknown(wr_addr_i[bank]), clk_i, rst_ni)
  end

endmodule
