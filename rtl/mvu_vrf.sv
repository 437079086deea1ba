// Vector register file of four lane slices with four 1R1W banks each, a group
// sitting in the same bank of every lane. Approved operand requests are
// collected per requester, each operand in its own queue, and bank reads are
// granted oldest slot first. The spread operands leave with their mask bits
// from a v0 shadow, and the writes of all ports meet in the write arbiter, one
// per bank.
`include "mvu_assert.svh"

module mvu_vrf
  import mvu_pkg::*;
(
  input logic                   clk_i,
  // The assertions' disable condition samples the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  input logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input flush_t                 flush_i,
  input logic   [NUM_SLOTS-1:0] slot_older_i[NUM_SLOTS],

  // Approved operand requests
  input  logic    [NUM_RQ-1:0] rq_valid_i,
  output logic    [NUM_RQ-1:0] rq_ready_o,
  input  op_req_t              rq_i      [NUM_RQ],

  // Operands
  output logic  [NUM_RQ-1:0] opnd_valid_o,
  input  logic  [NUM_RQ-1:0] opnd_ready_i,
  output opnd_t              opnd_o      [NUM_RQ],

  // Writes
  input  logic     [NUM_WP-1:0] wr_valid_i,
  output logic     [NUM_WP-1:0] wr_ready_o,
  input  wr_req_t               wr_i       [NUM_WP],
  output wr_done_t              wr_done_o  [NUM_WP],
  output rd_done_t              rd_done_o  [NUM_RQ]
);

  localparam int unsigned NumOpnds = 3;
  localparam logic [BANK_IDX_W-1:0] V0Bank = bank_of(GROUP_IDX_W'(0));

  // Requester table, operand fields in the order c, b, a. max_ratio is the log2
  // of the widest spread ratio. Only what a row names is built, and a request
  // outside its row fails an assertion in the collector.
  typedef struct packed {
    logic [NumOpnds-1:0]      reads;
    logic [NumOpnds-1:0][1:0] max_ratio;
    logic [NumOpnds-1:0][2:0] depth;
    logic [NumOpnds-1:0]      copy;
    logic                     mask;
  } rq_row_t;

  // Two entries give one beat per cycle in lockstep. The FMA's vs2 queue holds
  // two more so vs2 can run two groups ahead of the accumulator when both sit
  // in one bank, and vs2 copies a group it still holds.
  // verilog_format: off
  localparam rq_row_t RqTable[NUM_RQ] = '{
    // Widening, narrowing and extension
    RQ_IALU: '{reads: 3'b011, max_ratio: {2'd0, 2'd3, 2'd1}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    // Widening multiply-adds, addend in c
    RQ_IMUL: '{reads: 3'b111, max_ratio: {2'd0, 2'd1, 2'd1}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    RQ_FMA:  '{reads: 3'b111, max_ratio: {2'd0, 2'd1, 2'd1}, depth: {3'd2, 3'd4, 3'd2}, copy: 3'b010, mask: 1'b1},
    // Widening conversions spread vs2
    RQ_FDIV: '{reads: 3'b011, max_ratio: {2'd0, 2'd1, 2'd0}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    // Widening reductions spread vs2
    RQ_PERM: '{reads: 3'b011, max_ratio: {2'd0, 2'd1, 2'd0}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    // Index and mask reads
    RQ_LPX:  '{reads: 3'b001, max_ratio: {2'd0, 2'd0, 2'd0}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    RQ_LDX:  '{reads: 3'b001, max_ratio: {2'd0, 2'd0, 2'd0}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    // Load write permission, mask only
    RQ_LDW:  '{reads: 3'b000, max_ratio: {2'd0, 2'd0, 2'd0}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1},
    // Store data
    RQ_STD:  '{reads: 3'b001, max_ratio: {2'd0, 2'd0, 2'd0}, depth: {3'd2, 3'd2, 3'd2}, copy: 3'b000, mask: 1'b1}
  };
  // verilog_format: on

  logic                   active_q;

  logic [     SLOT_W-1:0] head_slot    [   NUM_RQ];
  logic [   NumOpnds-1:0] need         [   NUM_RQ];
  logic [   NumOpnds-1:0] yield_bid    [   NUM_RQ];
  logic [GROUP_IDX_W-1:0] need_group   [   NUM_RQ] [ NumOpnds];
  logic [   NumOpnds-1:0] grant        [   NUM_RQ];

  logic [  NUM_BANKS-1:0] rd_en;
  logic [BANK_ADDR_W-1:0] rd_addr      [NUM_BANKS];
  logic [    GROUP_W-1:0] bank_data    [NUM_BANKS];
  logic [     LANE_W-1:0] lane_rd_data [NUM_LANES] [NUM_BANKS];

  logic [  NUM_BANKS-1:0] bank_wr_en;
  logic [GROUP_IDX_W-1:0] bank_wr_group[NUM_BANKS];
  logic [BANK_ADDR_W-1:0] bank_wr_addr [NUM_BANKS];
  logic [    GROUP_W-1:0] bank_wr_data [NUM_BANKS];
  logic [    GROUP_W-1:0] bank_wr_mask [NUM_BANKS];
  logic [     LANE_W-1:0] lane_wr_data [NUM_LANES] [NUM_BANKS];
  logic [     LANE_W-1:0] lane_wr_mask [NUM_LANES] [NUM_BANKS];

  logic [       VLEN-1:0] v0_q;
  logic                   v0_write;
  logic                   v0_half;

  // Writes held off until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Requesters
  for (genvar rq = 0; rq < NUM_RQ; rq++) begin : g_rq
    localparam logic [NumOpnds-1:0] Reads = RqTable[rq].reads;
    localparam int unsigned NumRead = 32'(Reads[0]) + 32'(Reads[1]) + 32'(Reads[2]);
    localparam int unsigned DataW = (NumRead > 0) ? NumRead * GROUP_W : 1;

    // Only the bits of operands the row reads are used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DataW-1:0] opnd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    mvu_vrf_collect #(
      .READS    (Reads),
      .MAX_RATIO(RqTable[rq].max_ratio),
      .DEPTH    (RqTable[rq].depth),
      .COPY     (RqTable[rq].copy),
      .MASK     (RqTable[rq].mask)
    ) u_collect (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .rq_valid_i  (rq_valid_i[rq]),
      .rq_ready_o  (rq_ready_o[rq]),
      .rq_i        (rq_i[rq]),
      .head_slot_o (head_slot[rq]),
      .need_o      (need[rq]),
      .yield_o     (yield_bid[rq]),
      .need_group_o(need_group[rq]),
      .grant_i     (grant[rq]),
      .bank_data_i (bank_data),
      .v0_i        (v0_q),
      .wr_en_i     (bank_wr_en),
      .wr_group_i  (bank_wr_group),
      .opnd_valid_o(opnd_valid_o[rq]),
      .opnd_ready_i(opnd_ready_i[rq]),
      .opnd_slot_o (opnd_o[rq].slot),
      .opnd_ctx_o  (opnd_o[rq].ctx),
      .opnd_data_o (opnd_data),
      .opnd_mask_o (opnd_o[rq].mask),
      .rd_done_o   (rd_done_o[rq])
    );

    // Unread operands are zero
    logic [GROUP_W-1:0] opnd_field[NumOpnds];

    for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_opnd
      if (Reads[opnd]) begin : g_read
        localparam int unsigned Offset = (opnd > 0 ? 32'(Reads[0]) : 0) +
            (opnd > 1 ? 32'(Reads[1]) : 0);
        assign opnd_field[opnd] = opnd_data[Offset*GROUP_W+:GROUP_W];
      end else begin : g_absent
        assign opnd_field[opnd] = '0;
      end
    end

    assign opnd_o[rq].a = opnd_field[0];
    assign opnd_o[rq].b = opnd_field[1];
    assign opnd_o[rq].c = opnd_field[2];
  end

  mvu_vrf_read_arb u_read_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_older_i(slot_older_i),
    .slot_i      (head_slot),
    .need_i      (need),
    .yield_i     (yield_bid),
    .group_i     (need_group),
    .grant_o     (grant),
    .rd_en_o     (rd_en),
    .rd_addr_o   (rd_addr)
  );

  mvu_vrf_write_arb u_write_arb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_i       (active_q),
    .slot_older_i   (slot_older_i),
    .wr_valid_i     (wr_valid_i),
    .wr_ready_o     (wr_ready_o),
    .wr_i           (wr_i),
    .wr_done_o      (wr_done_o),
    .bank_wr_en_o   (bank_wr_en),
    .bank_wr_group_o(bank_wr_group),
    .bank_wr_data_o (bank_wr_data),
    .bank_wr_mask_o (bank_wr_mask)
  );

  // Lane slices
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_wr_addr[bank] = bank_addr_of(bank_wr_group[bank]);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_wr_data[lane][bank] = bank_wr_data[bank][lane*LANE_W+:LANE_W];
        lane_wr_mask[lane][bank] = bank_wr_mask[bank][lane*LANE_W+:LANE_W];
        bank_data[bank][lane*LANE_W+:LANE_W] = lane_rd_data[lane][bank];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    mvu_vrf_lane u_lane (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(lane_rd_data[lane]),
      .wr_en_i  (bank_wr_en),
      .wr_addr_i(bank_wr_addr),
      .wr_data_i(lane_wr_data[lane]),
      .wr_mask_i(lane_wr_mask[lane])
    );
  end

  // v0 shadow, written with bank
  assign v0_write = bank_wr_en[V0Bank] && bank_wr_group[V0Bank][GROUP_IDX_W-1:1] == '0;
  assign v0_half  = bank_wr_group[V0Bank][0];

  always_ff @(posedge clk_i) begin
    if (v0_write) begin
      v0_q[v0_half*GROUP_W+:GROUP_W] <= (v0_q[v0_half*GROUP_W+:GROUP_W] & ~bank_wr_mask[V0Bank]) |
          (bank_wr_data[V0Bank] & bank_wr_mask[V0Bank]);
    end
  end

  `MVU_ASSERT(V0GroupsShareBank, bank_of(GROUP_IDX_W'(1)) == V0Bank, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(FlushKnown, flush_i.valid, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RequestValidKnown, rq_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WriteValidKnown, wr_valid_i, clk_i, rst_ni)

endmodule
