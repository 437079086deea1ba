// Proof harnesses of the register file's two arbiters, every input free within the assumptions of their checkers
module vrf_read_arb_top
  import mvu_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [  NUM_SLOTS-1:0] slot_older[NUM_SLOTS],
    input logic [     SLOT_W-1:0] rq_slot   [NUM_RQ],
    input logic [            2:0] need      [NUM_RQ],
    input logic [            2:0] yield_bid [NUM_RQ],
    input logic [GROUP_IDX_W-1:0] group     [NUM_RQ][3]
);

  logic [2:0] grant[NUM_RQ];
  logic [NUM_BANKS-1:0] rd_en;
  logic [BANK_ADDR_W-1:0] rd_addr[NUM_BANKS];

  mvu_vrf_read_arb u_read_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_older_i(slot_older),
      .slot_i      (rq_slot),
      .need_i      (need),
      .yield_i     (yield_bid),
      .group_i     (group),
      .grant_o     (grant),
      .rd_en_o     (rd_en),
      .rd_addr_o   (rd_addr)
  );

endmodule

module vrf_write_arb_top
  import mvu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_SLOTS-1:0] slot_older[NUM_SLOTS],
    input logic                 active,
    input logic [   NUM_WP-1:0] wr_valid,
    input wr_req_t              wr        [NUM_WP]
);

  logic [NUM_WP-1:0] wr_ready;
  wr_done_t wr_done[NUM_WP];
  logic [NUM_BANKS-1:0] bank_wr_en;
  logic [GROUP_IDX_W-1:0] bank_wr_group[NUM_BANKS];
  logic [GROUP_W-1:0] bank_wr_data[NUM_BANKS];
  logic [GROUP_W-1:0] bank_wr_mask[NUM_BANKS];

  mvu_vrf_write_arb u_write_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active),
      .slot_older_i   (slot_older),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr),
      .wr_done_o      (wr_done),
      .bank_wr_en_o   (bank_wr_en),
      .bank_wr_group_o(bank_wr_group),
      .bank_wr_data_o (bank_wr_data),
      .bank_wr_mask_o (bank_wr_mask)
  );

endmodule
