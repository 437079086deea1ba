// Register writes of mvu_lsu_load against its runs, from the unit's ports.
// We follow one watched register byte: the run that covers it is picked at
// intake, and the byte must reach exactly one write of that run's load with
// the memory byte the run names, before any write of a younger load. Writes
// come only from live loads that have made their first move. A testbench
// binds it with WATCH off, since its memory holds no watched byte.
`include "mvu_formal.svh"

module mvu_lsu_load_check
  import mvu_pkg::*;
#(
  parameter bit WATCH = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,
  input flush_t flush_i,

  // Ports of mvu_lsu_load
  input logic              run_valid_i,
  input logic              run_ready_o,
  input mem_txn_t          run_i,
  input logic              move_req_o,
  input logic [SLOT_W-1:0] move_slot_o,
  input logic              move_grant_i,
  input logic              cpl_req_o,
  input logic [SLOT_W-1:0] cpl_slot_o,
  input logic              cpl_grant_i,
  input logic              wr_valid_o,
  input logic              wr_ready_i,
  input wr_req_t           wr_o,

  // Watched byte: register byte, memory address and data, and the pick
  input logic                  watch_pick_i,
  input logic [VRF_BYTE_W-1:0] watch_byte_i,
  input logic [   PADDR_W-1:0] watch_addr_i,
  input logic [           7:0] watch_data_i
);

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;

  logic run_push, write_fire, cpl_fire, move_fire;
  logic [SLOT_W-1:0] run_slot;
  logic [VRF_BYTE_W:0] run_end;
  logic run_covers, write_covers;
  logic [GROUP_IDX_W-1:0] watch_group;
  logic [4:0] watch_lane;

  assign run_push = run_valid_i && run_ready_o;
  assign write_fire = wr_valid_o && wr_ready_i;
  assign cpl_fire = cpl_req_o && cpl_grant_i;
  assign move_fire = move_req_o && move_grant_i;
  assign watch_group = watch_byte_i[VRF_BYTE_W-1:5];
  assign watch_lane = watch_byte_i[4:0];
  assign run_end = {1'b0, run_i.vrf_byte} + (VRF_BYTE_W + 1)'(run_i.nbytes);
  assign run_covers = run_i.nbytes != '0 && run_i.vrf_byte <= watch_byte_i &&
      {1'b0, watch_byte_i} < run_end;
  assign write_covers = wr_o.group == watch_group && wr_o.be[watch_lane];

  // Loads by slot
  logic open_q;
  logic [SLOT_W-1:0] open_slot_q;
  slot_mask_t live_q, moved_q, covered_q, flushed;
  logic [1:0] written_q[NUM_SLOTS];

  assign run_slot = run_i.first ? run_i.slot : open_slot_q;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      flushed[slot] = flush_i.valid && flush_i.slots[slot];
    end
  end

  // Watched run and its load
  logic watch_q, watch_live_q, younger_q;
  logic [SLOT_W-1:0] watch_slot_q;
  slot_mask_t after_watch_q;
  logic [1:0] watch_written;
  logic watch_pick;

  assign watch_pick = WATCH && run_push && watch_pick_i && !watch_q;
  assign watch_written = written_q[watch_slot_q] +
      2'(write_fire && write_covers && wr_o.slot == watch_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_slot_q <= '0;
      live_q <= '0;
      moved_q <= '0;
      covered_q <= '0;
      watch_q <= 1'b0;
      watch_live_q <= 1'b0;
      watch_slot_q <= '0;
      after_watch_q <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) written_q[slot] <= '0;
    end else begin
      if (write_fire && write_covers && written_q[wr_o.slot] != 2'd3) begin
        written_q[wr_o.slot] <= written_q[wr_o.slot] + 1'b1;
      end
      if (move_fire) moved_q[move_slot_o] <= 1'b1;
      live_q <= (live_q & ~flushed) & ~(cpl_fire ? slot_mask_t'(1) << cpl_slot_o : '0) |
          ((run_push && run_i.first) ? slot_mask_t'(1) << run_i.slot : '0);

      if (run_push) begin
        open_q <= !run_i.last;
        open_slot_q <= run_slot;
        if (run_i.first) begin
          moved_q[run_i.slot] <= 1'b0;
          covered_q[run_i.slot] <= run_covers;
          written_q[run_i.slot] <= '0;
          after_watch_q[run_i.slot] <= watch_q;
        end else if (run_covers) begin
          covered_q[run_slot] <= 1'b1;
        end
      end
      if (open_q && flushed[open_slot_q] && !(run_push && run_i.first)) open_q <= 1'b0;

      if (watch_pick) begin
        watch_q <= 1'b1;
        watch_live_q <= 1'b1;
        watch_slot_q <= run_slot;
      end else if (watch_live_q && (flushed[watch_slot_q] ||
                                    (cpl_fire && cpl_slot_o == watch_slot_q))) begin
        watch_live_q <= 1'b0;
      end
    end
  end

  // Writes only of live loads that have moved, never in their flush cycle
  `MVU_PROVE(WriteOfLiveLoad, wr_valid_o, live_q[wr_o.slot] && !flushed[wr_o.slot], clk_i, rst_ni)
  `MVU_PROVE(WriteAfterMove, wr_valid_o, moved_q[wr_o.slot], clk_i, rst_ni)
  `MVU_PROVE(WriteIsFullGroup, wr_valid_o, wr_o.kind == WR_FULL, clk_i, rst_ni)
  `MVU_PROVE(ByteOfSomeRun, wr_valid_o && write_covers, covered_q[wr_o.slot], clk_i, rst_ni)

  // The watched byte: nothing before its run, then its data exactly once and
  // ahead of every younger load
  `MVU_PROVE(NoByteBeforeRun, watch_pick && !run_i.first, written_q[run_slot] == '0 &&
             !(write_fire && write_covers && wr_o.slot == run_slot), clk_i, rst_ni)
  `MVU_PROVE(ByteData, watch_live_q && write_fire && write_covers && wr_o.slot == watch_slot_q,
             wr_o.data[8*watch_lane+:8] == watch_data_i, clk_i, rst_ni)
  `MVU_PROVE(ByteOnce, watch_live_q, watch_written <= 2'd1, clk_i, rst_ni)
  `MVU_PROVE(ByteBeforeCompletion, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
             watch_written == 2'd1, clk_i, rst_ni)
  `MVU_PROVE(ByteBeforeYounger, watch_live_q && write_fire && after_watch_q[wr_o.slot] &&
             live_q[wr_o.slot] && wr_o.slot != watch_slot_q, watch_written == 2'd1, clk_i, rst_ni)

  // Intake: a first run opens a load on a free slot, the other runs continue
  // the open one, and one run at most of a load covers the watched byte
  `MVU_ASSUME(RunOpensOrContinues, run_valid_i, run_i.first == !open_q &&
              (run_i.first ? !live_q[run_i.slot] :
               run_i.slot == open_slot_q && !flushed[open_slot_q]), clk_i, rst_ni)
  `MVU_ASSUME(OneRunPerByte, run_valid_i && run_covers, run_i.first || !covered_q[run_slot],
              clk_i, rst_ni)
  `MVU_ASSUME(PickCoversByte, WATCH && run_valid_i && watch_pick_i && !watch_q, run_covers &&
              watch_addr_i == run_i.addr + PADDR_W'(watch_byte_i - run_i.vrf_byte), clk_i, rst_ni)

  // The sequencer flushes only slots that have not moved, and grants a move
  // only when asked and outside the flush cycle
  `MVU_ASSUME(FlushOnlyUnmoved, flush_i.valid, (flush_i.slots & moved_q & live_q) == '0, clk_i,
              rst_ni)
  `MVU_ASSUME(MoveWhenAsked, move_grant_i, move_req_o && !flush_i.valid, clk_i, rst_ni)
  `MVU_ASSUME(CompletionWhenAsked, cpl_grant_i, cpl_req_o, clk_i, rst_ni)

  // The witnesses follow the watched byte, so they exist only with WATCH on
  if (WATCH) begin : g_witness
    `MVU_WITNESS(ByteWritten, watch_live_q && write_fire && write_covers &&
                 wr_o.slot == watch_slot_q, clk_i, rst_ni)
    `MVU_WITNESS(WatchedLoadCompletes, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
                 clk_i, rst_ni)
    `MVU_WITNESS(YoungerWritesAfter, watch_q && write_fire && after_watch_q[wr_o.slot], clk_i,
                 rst_ni)
  end

endmodule
