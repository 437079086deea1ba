// Write arbiter granting one write per bank per cycle, oldest slot first. The
// winner of each bank is picked on the raw requests and only then placed onto a
// full group with a bit mask, so placement is built once per bank rather than
// once per port.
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
  output wr_done_t                   wr_done_o      [   NUM_WP],
  output logic     [  NUM_BANKS-1:0] bank_wr_en_o,
  output logic     [GROUP_IDX_W-1:0] bank_wr_group_o[NUM_BANKS],
  output logic     [    GROUP_W-1:0] bank_wr_data_o [NUM_BANKS],
  output logic     [    GROUP_W-1:0] bank_wr_mask_o [NUM_BANKS]
);

  localparam int unsigned HalfW = GROUP_W / 2;
  localparam int unsigned NarrowW = LANE_W / 2;
  localparam int unsigned MaskBitsW = 32;
  localparam int unsigned WordShift = $clog2(MaskBitsW);
  localparam int unsigned NumWords = GROUP_W / MaskBitsW;

  logic    [BANK_IDX_W-1:0] port_bank [   NUM_WP];
  logic    [    SLOT_W-1:0] port_slot [   NUM_WP];
  logic    [    NUM_WP-1:0] bid       [NUM_BANKS];
  logic    [    NUM_WP-1:0] win       [NUM_BANKS];
  wr_req_t                  winner_req[NUM_BANKS];

  // Mask bits at a bit offset that is a multiple of four. They are shifted by
  // whole nibbles within a 32-bit word and then placed on that word and the
  // next.
  function automatic logic [GROUP_W-1:0] place_mask_bits(input logic [MaskBitsW-1:0] bits,
                                                         input logic [7:2] offset);
    logic [2*MaskBitsW-1:0] shifted;
    logic [GROUP_W-1:0] placed;
    shifted = (2 * MaskBitsW)'(bits) << {offset[WordShift-1:2], 2'b00};
    placed  = '0;
    for (int word = 0; word < NumWords; word++) begin
      if (offset[7:WordShift] == 3'(word)) begin
        placed[word*MaskBitsW+:MaskBitsW] |= shifted[MaskBitsW-1:0];
      end
      if (word > 0 && offset[7:WordShift] == 3'(word - 1)) begin
        placed[word*MaskBitsW+:MaskBitsW] |= shifted[2*MaskBitsW-1:MaskBitsW];
      end
    end
    return placed;
  endfunction

  // Bids per bank
  for (genvar wp = 0; wp < NUM_WP; wp++) begin : g_port
    assign port_bank[wp] = bank_of(wr_i[wp].group);
    assign port_slot[wp] = wr_i[wp].slot;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int wp = 0; wp < NUM_WP; wp++) begin
        bid[bank][wp] = active_i && wr_valid_i[wp] && port_bank[wp] == BANK_IDX_W'(bank);
      end
    end
  end

  mvu_vrf_age_arb #(
    .NUM_REQ(NUM_WP),
    .NUM_RES(NUM_BANKS)
  ) u_age_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_older_i(slot_older_i),
    .slot_i      (port_slot),
    .yield_i     ('{default: '0}),
    .bid_i       (bid),
    .win_o       (win)
  );

  // Winner of each bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      winner_req[bank] = '0;
      for (int wp = 0; wp < NUM_WP; wp++) begin
        winner_req[bank] |= win[bank][wp] ? wr_i[wp] : '0;
      end
      bank_wr_en_o[bank] = win[bank] != '0;
      bank_wr_group_o[bank] = winner_req[bank].group;
    end
  end

  // Placement onto the group
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      // Slot, group, last and the low offset bits of the winner are not placed
      /* verilator lint_off UNUSEDSIGNAL */
      wr_req_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [HalfW-1:0] half_data;
      logic [HalfW-1:0] half_mask;
      req = winner_req[bank];
      half_data = '0;
      half_mask = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        half_data[lane*NarrowW+:NarrowW] = req.data[lane*LANE_W+:NarrowW];
        for (int byte_index = 0; byte_index < NarrowW / 8; byte_index++) begin
          half_mask[lane*NarrowW+byte_index*8+:8] = {8{req.be[lane*LANE_BYTES+byte_index]}};
        end
      end

      bank_wr_data_o[bank] = '0;
      bank_wr_mask_o[bank] = '0;
      unique case (req.kind)
        WR_FULL: begin
          bank_wr_data_o[bank] = req.data;
          for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
            bank_wr_mask_o[bank][byte_index*8+:8] = {8{req.be[byte_index]}};
          end
        end
        WR_NARROW: begin
          bank_wr_data_o[bank] = req.half ? {half_data, HalfW'(0)} : {HalfW'(0), half_data};
          bank_wr_mask_o[bank] = req.half ? {half_mask, HalfW'(0)} : {HalfW'(0), half_mask};
        end
        WR_MASK: begin
          bank_wr_data_o[bank] = place_mask_bits(req.data[MaskBitsW-1:0], req.bit_offset[7:2]);
          bank_wr_mask_o[bank] = place_mask_bits(req.be[MaskBitsW-1:0], req.bit_offset[7:2]);
        end
        default: ;
      endcase
    end
  end

  // Handshake and reports at write
  always_comb begin
    for (int wp = 0; wp < NUM_WP; wp++) begin
      wr_ready_o[wp] = win[port_bank[wp]][wp];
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
    `MVU_ASSERT(MaskOffsetAligned,
                wr_valid_i[wp] && wr_i[wp].kind == WR_MASK |-> wr_i[wp].bit_offset[1:0] == 2'b00,
                clk_i, rst_ni)
    `MVU_ASSERT(MaskBitsInGroup,
                wr_valid_i[wp] && wr_i[wp].kind == WR_MASK |->
                    ((GROUP_W + MaskBitsW)'(port_req.be[MaskBitsW-1:0]) << port_req.bit_offset)
                    >> GROUP_W == '0,
                clk_i, rst_ni)
  end

endmodule
