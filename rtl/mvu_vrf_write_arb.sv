// Write arbiter: one write per bank per cycle, the oldest slot first. Every
// port's write is placed onto a full group with a bit mask before the pick,
// so the banks see only masked group writes.
`include "mvu_assert.svh"

module mvu_vrf_write_arb
  import mvu_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       active_i,
  input  logic     [  NUM_SLOTS-1:0] slot_older_i   [NUM_SLOTS],
  input  logic     [     NUM_WP-1:0] wr_valid_i,
  output logic     [     NUM_WP-1:0] wr_ready_o,
  input  wr_req_t                    wr_i           [   NUM_WP],
  output logic     [     NUM_WP-1:0] wr_credit_o,
  output wr_done_t                   wr_done_o      [   NUM_WP],
  output logic     [  NUM_BANKS-1:0] bank_wr_en_o,
  output logic     [GROUP_IDX_W-1:0] bank_wr_group_o[NUM_BANKS],
  output logic     [    GROUP_W-1:0] bank_wr_data_o [NUM_BANKS],
  output logic     [    GROUP_W-1:0] bank_wr_mask_o [NUM_BANKS]
);

  localparam int unsigned HalfW = GROUP_W / 2;
  localparam int unsigned NarrowW = LANE_W / 2;
  localparam int unsigned MaskBitsW = 32;

  logic [   GROUP_W-1:0] placed_data[   NUM_WP];
  logic [   GROUP_W-1:0] placed_mask[   NUM_WP];
  logic [BANK_IDX_W-1:0] port_bank  [   NUM_WP];
  logic [    SLOT_W-1:0] port_slot  [   NUM_WP];
  logic [    NUM_WP-1:0] bid        [NUM_BANKS];
  logic [    NUM_WP-1:0] win        [NUM_BANKS];

  // Placement onto the group
  always_comb begin
    for (int wp = 0; wp < NUM_WP; wp++) begin
      logic [HalfW-1:0] half_data;
      logic [HalfW-1:0] half_mask;
      half_data = '0;
      half_mask = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        half_data[lane*NarrowW+:NarrowW] = wr_i[wp].data[lane*LANE_W+:NarrowW];
        for (int byte_index = 0; byte_index < NarrowW / 8; byte_index++) begin
          half_mask[lane*NarrowW+byte_index*8+:8] = {8{wr_i[wp].be[lane*LANE_BYTES+byte_index]}};
        end
      end

      placed_data[wp] = '0;
      placed_mask[wp] = '0;
      unique case (wr_i[wp].kind)
        WR_FULL: begin
          placed_data[wp] = wr_i[wp].data;
          for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
            placed_mask[wp][byte_index*8+:8] = {8{wr_i[wp].be[byte_index]}};
          end
        end
        WR_NARROW: begin
          placed_data[wp] = wr_i[wp].half ? {half_data, HalfW'(0)} : {HalfW'(0), half_data};
          placed_mask[wp] = wr_i[wp].half ? {half_mask, HalfW'(0)} : {HalfW'(0), half_mask};
        end
        WR_MASK: begin
          placed_data[wp] = GROUP_W'(wr_i[wp].data[MaskBitsW-1:0]) << wr_i[wp].bit_offset;
          placed_mask[wp] = GROUP_W'(wr_i[wp].be[MaskBitsW-1:0]) << wr_i[wp].bit_offset;
        end
        default: ;
      endcase
    end
  end

  // Bids per bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int wp = 0; wp < NUM_WP; wp++) begin
        bid[bank][wp] = active_i && wr_valid_i[wp] && port_bank[wp] == BANK_IDX_W'(bank);
      end
    end
  end

  for (genvar wp = 0; wp < NUM_WP; wp++) begin : g_port
    assign port_bank[wp] = bank_of(wr_i[wp].group);
    assign port_slot[wp] = wr_i[wp].slot;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mvu_vrf_age_arb #(
      .NUM_REQ(NUM_WP)
    ) u_age_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_older_i(slot_older_i),
      .bid_i       (bid[bank]),
      .slot_i      (port_slot),
      .win_o       (win[bank])
    );
  end

  // Bank write of the winner
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_wr_en_o[bank] = win[bank] != '0;
      bank_wr_group_o[bank] = '0;
      bank_wr_data_o[bank] = '0;
      bank_wr_mask_o[bank] = '0;
      for (int wp = 0; wp < NUM_WP; wp++) begin
        if (win[bank][wp]) begin
          bank_wr_group_o[bank] |= wr_i[wp].group;
          bank_wr_data_o[bank] |= placed_data[wp];
          bank_wr_mask_o[bank] |= placed_mask[wp];
        end
      end
    end
  end

  // Handshake and reports, all in the cycle of the bank write
  always_comb begin
    for (int wp = 0; wp < NUM_WP; wp++) begin
      wr_ready_o[wp] = win[port_bank[wp]][wp];
      wr_credit_o[wp] = wr_ready_o[wp];
      wr_done_o[wp].valid = wr_ready_o[wp];
      wr_done_o[wp].slot = wr_i[wp].slot;
      wr_done_o[wp].group = wr_i[wp].group;
      wr_done_o[wp].last = wr_i[wp].last;
    end
  end

  for (genvar wp = 0; wp < NUM_WP; wp++) begin : g_check
    wr_req_t port_req;
    assign port_req = wr_i[wp];

`ifndef SYNTHESIS
    // Compare the held payload with a copy of the previous cycle, because
    // $stable inside a generate loop compares the wrong values in Verilator 5.052
    wr_req_t port_req_q;
    always_ff @(posedge clk_i) begin
      port_req_q <= port_req;
    end

    `MVU_ASSERT(WriteStable,
                wr_valid_i[wp] && !wr_ready_o[wp] |=> wr_valid_i[wp] && port_req == port_req_q,
                clk_i, rst_ni)
`endif

    `MVU_ASSERT(ReadyOnlyValid, wr_ready_o[wp] |-> wr_valid_i[wp], clk_i, rst_ni)
    `MVU_ASSERT(KindKnown, wr_valid_i[wp] |-> wr_i[wp].kind inside {WR_FULL, WR_NARROW, WR_MASK},
                clk_i, rst_ni)
    `MVU_ASSERT(MaskBitsInGroup,
                wr_valid_i[wp] && wr_i[wp].kind == WR_MASK |->
                    ((GROUP_W + MaskBitsW)'(port_req.be[MaskBitsW-1:0]) << port_req.bit_offset)
                    >> GROUP_W == '0,
                clk_i, rst_ni)
  end

endmodule
