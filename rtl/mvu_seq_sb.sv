// Chaining scoreboard of the sequencer. Every slot keeps a mask of the groups
// it still has to write and of those it still has to read. Each cycle we fold
// the masks of all older slots into two hazard vectors per slot, so an operand
// request needs only a lookup by slot and group.
`include "mvu_assert.svh"

module mvu_seq_sb
  import mvu_pkg::*;
(
  input logic clk_i,
  // Assertions sample the reset synchronously through disable iff
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Slot table, now and next
  input logic [NUM_SLOTS-1:0] slot_valid_q_i,
  input logic [NUM_SLOTS-1:0] slot_older_q_i[NUM_SLOTS],
  input logic [NUM_SLOTS-1:0] slot_valid_d_i,
  input logic [NUM_SLOTS-1:0] slot_older_d_i[NUM_SLOTS],

  // Slot events
  input logic                      alloc_valid_i,
  input logic     [    SLOT_W-1:0] alloc_slot_i,
  input logic     [NUM_GROUPS-1:0] alloc_rd_groups_i,
  input logic                      alloc_rd_hold_i,
  input logic     [NUM_GROUPS-1:0] alloc_wr_groups_i,
  input logic     [ NUM_SLOTS-1:0] complete_set_i,
  input logic     [ NUM_SLOTS-1:0] flush_set_i,
  input wr_done_t                  wr_done_i        [NUM_WP],
  input rd_done_t                  rd_done_i        [NUM_RQ],

  // Operand requests
  input  logic    [NUM_RQ-1:0] rq_valid_i,
  output logic    [NUM_RQ-1:0] rq_ready_o,
  input  op_req_t              rq_i          [NUM_RQ],
  output logic    [NUM_RQ-1:0] vrf_rq_valid_o,
  input  logic    [NUM_RQ-1:0] vrf_rq_ready_i,
  output op_req_t              vrf_rq_o      [NUM_RQ]
);

  typedef logic [NUM_GROUPS-1:0] group_mask_t;

  localparam int unsigned MaskGroupShift = $clog2(GROUP_W);

  // Per-slot group state
  group_mask_t unwritten_q[NUM_SLOTS];
  group_mask_t unwritten_d[NUM_SLOTS];
  group_mask_t reading_q[NUM_SLOTS];
  group_mask_t reading_d[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] hold_reads_q;

  // Hazards over older slots
  group_mask_t write_block_q[NUM_SLOTS];
  group_mask_t write_block_d[NUM_SLOTS];
  group_mask_t read_block_q[NUM_SLOTS];
  group_mask_t read_block_d[NUM_SLOTS];

  // Group state updates
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      unwritten_d[slot] = unwritten_q[slot];
      reading_d[slot]   = reading_q[slot];

      for (int wp = 0; wp < NUM_WP; wp++) begin
        if (wr_done_i[wp].valid && wr_done_i[wp].last && wr_done_i[wp].slot == SLOT_W'(slot)) begin
          unwritten_d[slot][wr_done_i[wp].group] = 1'b0;
        end
      end

      for (int rq = 0; rq < NUM_RQ; rq++) begin
        if (rd_done_i[rq].valid && rd_done_i[rq].slot == SLOT_W'(slot) &&
            !hold_reads_q[slot]) begin
          reading_d[slot] = reading_d[slot] & ~rd_done_i[rq].release_groups;
        end
      end

      // Completed slot clears both masks
      if (complete_set_i[slot]) begin
        unwritten_d[slot] = '0;
        reading_d[slot]   = '0;
      end

      if (alloc_valid_i && alloc_slot_i == SLOT_W'(slot)) begin
        unwritten_d[slot] = alloc_wr_groups_i;
        reading_d[slot]   = alloc_rd_groups_i;
      end
    end
  end

  // Reads kept until completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_reads_q <= '0;
    end else if (alloc_valid_i) begin
      hold_reads_q[alloc_slot_i] <= alloc_rd_hold_i;
    end
  end

  // Fold older slots
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      write_block_d[slot] = '0;
      read_block_d[slot]  = '0;
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (slot_older_d_i[slot][other] && slot_valid_d_i[other]) begin
          write_block_d[slot] = write_block_d[slot] | unwritten_d[other];
          read_block_d[slot]  = read_block_d[slot] | reading_d[other];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        unwritten_q[slot] <= '0;
        reading_q[slot] <= '0;
        write_block_q[slot] <= '0;
        read_block_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        unwritten_q[slot] <= unwritten_d[slot];
        reading_q[slot] <= reading_d[slot];
        write_block_q[slot] <= write_block_d[slot];
        read_block_q[slot] <= read_block_d[slot];
      end
    end
  end

  // Request check
  logic [NUM_RQ-1:0] hazard;

  always_comb begin
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      group_mask_t unwritten_older;
      group_mask_t reading_older;
      logic [GROUP_IDX_W-1:0] mask_group;

      unwritten_older = write_block_q[rq_i[rq].slot];
      reading_older = read_block_q[rq_i[rq].slot];
      mask_group = GROUP_IDX_W'(rq_i[rq].mask_base >> MaskGroupShift);

      hazard[rq] = (rq_i[rq].a.valid && rq_i[rq].a.read && unwritten_older[rq_i[rq].a.group]) ||
          (rq_i[rq].b.valid && rq_i[rq].b.read && unwritten_older[rq_i[rq].b.group]) ||
          (rq_i[rq].c.valid && rq_i[rq].c.read && unwritten_older[rq_i[rq].c.group]) ||
          (rq_i[rq].mask_valid && unwritten_older[mask_group]) ||
          (rq_i[rq].dst_valid &&
           (unwritten_older[rq_i[rq].dst_group] || reading_older[rq_i[rq].dst_group]));

      // Held back in the kill cycle because the register file flushes the slot
      // in that same cycle.
      vrf_rq_valid_o[rq] = rq_valid_i[rq] && !hazard[rq] && !flush_set_i[rq_i[rq].slot];
      rq_ready_o[rq] = vrf_rq_valid_o[rq] && vrf_rq_ready_i[rq];
      vrf_rq_o[rq] = rq_i[rq];
    end
  end

`ifndef SYNTHESIS
  // Hazards recomputed without folding
  group_mask_t write_block_now[NUM_SLOTS];
  group_mask_t read_block_now[NUM_SLOTS];
  logic [NUM_RQ-1:0] forward_hazard;
  logic [NUM_SLOTS-1:0] block_mismatch;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      write_block_now[slot] = '0;
      read_block_now[slot]  = '0;
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (slot_valid_q_i[other] && slot_older_q_i[slot][other]) begin
          write_block_now[slot] = write_block_now[slot] | unwritten_q[other];
          read_block_now[slot]  = read_block_now[slot] | reading_q[other];
        end
      end
      block_mismatch[slot] = slot_valid_q_i[slot] &&
          (write_block_now[slot] != write_block_q[slot] ||
           read_block_now[slot] != read_block_q[slot]);
    end

    for (int rq = 0; rq < NUM_RQ; rq++) begin
      group_mask_t raw;
      group_mask_t war;
      raw = write_block_now[rq_i[rq].slot];
      war = read_block_now[rq_i[rq].slot];
      forward_hazard[rq] = 1'b0;
      if (rq_i[rq].a.valid && rq_i[rq].a.read && raw[rq_i[rq].a.group]) forward_hazard[rq] = 1'b1;
      if (rq_i[rq].b.valid && rq_i[rq].b.read && raw[rq_i[rq].b.group]) forward_hazard[rq] = 1'b1;
      if (rq_i[rq].c.valid && rq_i[rq].c.read && raw[rq_i[rq].c.group]) forward_hazard[rq] = 1'b1;
      if (rq_i[rq].mask_valid && raw[GROUP_IDX_W'(rq_i[rq].mask_base>>MaskGroupShift)]) begin
        forward_hazard[rq] = 1'b1;
      end
      if (rq_i[rq].dst_valid && (raw[rq_i[rq].dst_group] || war[rq_i[rq].dst_group])) begin
        forward_hazard[rq] = 1'b1;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Slots allocated with no group, which decode gives an instruction with no
  // active element
  logic [NUM_SLOTS-1:0] holds_nothing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_nothing_q <= '0;
    end else if (alloc_valid_i) begin
      holds_nothing_q[alloc_slot_i] <= alloc_rd_groups_i == '0 && alloc_wr_groups_i == '0;
    end
  end
`endif

  // Invariants
  `MVU_ASSERT(BlockMatchesSlots, block_mismatch == '0, clk_i, rst_ni)
  `MVU_ASSERT(NoForwardWithHazard, (vrf_rq_valid_o & forward_hazard) == '0, clk_i, rst_ni)

  for (genvar rq = 0; rq < NUM_RQ; rq++) begin : g_rq_checks
`ifndef SYNTHESIS
    // Last cycle's request, kept by hand because $stable misreads these wide
    // structs in the simulator
    op_req_t request_q;
    op_req_t forwarded_q;
    logic hold_request_q;
    logic hold_forward_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q <= '0;
        forwarded_q <= '0;
        hold_request_q <= 1'b0;
        hold_forward_q <= 1'b0;
      end else begin
        request_q <= rq_i[rq];
        forwarded_q <= vrf_rq_o[rq];
        hold_request_q <= rq_valid_i[rq] && !rq_ready_o[rq] && (flush_set_i == '0);
        hold_forward_q <= vrf_rq_valid_o[rq] && !vrf_rq_ready_i[rq] && (flush_set_i == '0);
      end
    end
`endif

    `MVU_ASSERT(RequestFromLiveSlot, rq_valid_i[rq] |-> slot_valid_q_i[rq_i[rq].slot], clk_i,
                rst_ni)
    `MVU_ASSERT(RequestHeldUntilTaken, hold_request_q |-> rq_valid_i[rq] && rq_i[rq] == request_q,
                clk_i, rst_ni)
    `MVU_ASSERT(
        ForwardHeldUntilTaken,
        hold_forward_q && flush_set_i == '0 |-> vrf_rq_valid_o[rq] && vrf_rq_o[rq] == forwarded_q,
        clk_i, rst_ni)
    `MVU_ASSERT(ReleaseFromLiveSlot, rd_done_i[rq].valid |-> slot_valid_q_i[rd_done_i[rq].slot],
                clk_i, rst_ni)
    `MVU_ASSERT(NoRequestWithoutGroups, rq_valid_i[rq] |-> !holds_nothing_q[rq_i[rq].slot], clk_i,
                rst_ni)
  end

  for (genvar wp = 0; wp < NUM_WP; wp++) begin : g_wp_checks
    `MVU_ASSERT(WriteFromLiveSlot, wr_done_i[wp].valid |-> slot_valid_q_i[wr_done_i[wp].slot],
                clk_i, rst_ni)
    `MVU_ASSERT(NoWriteWithoutGroups, wr_done_i[wp].valid |-> !holds_nothing_q[wr_done_i[wp].slot],
                clk_i, rst_ni)
  end

  `MVU_ASSERT(AllocIntoFreeSlot, alloc_valid_i |-> !slot_valid_q_i[alloc_slot_i], clk_i, rst_ni)

endmodule
