// Write channels of mvu_lsu_store against its runs, from the unit's ports.
// We follow one watched memory byte, which exactly one run covers: it must
// leave in exactly one W beat, with its strobe and the register byte the run
// names, while its store is live and has made its first move, and the AW
// that carries it goes out before the first burst of any younger store.
// Bursts use id 0, at most AXI_MAX_WRITES go unanswered, and every W beat
// belongs to a burst already sent, with last on its final beat. A testbench
// binds it with WATCH off, since its memory and registers hold no watched byte.
`include "mvu_formal.svh"

module mvu_lsu_store_check
  import mvu_pkg::*;
#(
  parameter int unsigned LINE_W = 8,
  parameter bit WATCH = 1'b1
) (
  input logic   clk_i,
  input logic   rst_ni,
  input flush_t flush_i,

  // Ports of mvu_lsu_store
  input logic              run_valid_i,
  input logic              run_ready_o,
  input mem_txn_t          run_i,
  input logic              move_req_o,
  input logic [SLOT_W-1:0] move_slot_o,
  input logic              move_grant_i,
  input logic              cpl_req_o,
  input logic [SLOT_W-1:0] cpl_slot_o,
  input logic              cpl_grant_i,
  input logic              axi_aw_valid_o,
  input logic              axi_aw_ready_i,
  input axi_aw_t           axi_aw_o,
  input logic              axi_w_valid_o,
  input logic              axi_w_ready_i,
  input axi_w_t            axi_w_o,
  input logic              axi_b_valid_i,
  input logic              axi_b_ready_o,

  // Watched byte: memory address, register byte and data, and the pick
  input logic                  watch_pick_i,
  input logic [   PADDR_W-1:0] watch_addr_i,
  input logic [VRF_BYTE_W-1:0] watch_byte_i,
  input logic [           7:0] watch_data_i
);

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [LINE_W-1:0] line_t;

  localparam int unsigned CountW = $clog2(AXI_MAX_WRITES + 1);
  localparam int unsigned BurstIdxW = $clog2(AXI_MAX_WRITES);

  logic run_push, cpl_fire, move_fire, aw_fire, w_fire, b_fire;
  logic [SLOT_W-1:0] run_slot;
  logic run_covers;
  line_t watch_line;

  assign run_push = run_valid_i && run_ready_o;
  assign cpl_fire = cpl_req_o && cpl_grant_i;
  assign move_fire = move_req_o && move_grant_i;
  assign aw_fire = axi_aw_valid_o && axi_aw_ready_i;
  assign w_fire = axi_w_valid_o && axi_w_ready_i;
  assign b_fire = axi_b_valid_i && axi_b_ready_o;
  assign watch_line = watch_addr_i[LINE_W+4:5];
  assign run_covers = run_i.nbytes != '0 && run_i.addr <= watch_addr_i &&
      watch_addr_i < run_i.addr + PADDR_W'(run_i.nbytes);

  // Stores by slot
  logic open_q;
  logic [SLOT_W-1:0] open_slot_q;
  slot_mask_t live_q, moved_q, after_watch_q, flushed;

  assign run_slot = run_i.first ? run_i.slot : open_slot_q;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      flushed[slot] = flush_i.valid && flush_i.slots[slot];
    end
  end

  // Bursts sent and not yet answered, and those still owed W beats, in order
  logic [CountW-1:0] unanswered_q;
  line_t burst_line_q[AXI_MAX_WRITES];
  logic [AXI_LEN_W:0] burst_left_q[AXI_MAX_WRITES];
  logic [BurstIdxW:0] burst_head_q, burst_tail_q;
  logic [BurstIdxW-1:0] head_index;
  line_t w_line_q;
  logic [AXI_LEN_W:0] w_done_q;
  logic bursts_owed, aw_covers, w_covers;
  line_t aw_line;

  assign head_index = burst_head_q[BurstIdxW-1:0];
  assign bursts_owed = burst_head_q != burst_tail_q;
  assign aw_line = axi_aw_o.addr[LINE_W+4:5];
  assign aw_covers = aw_line <= watch_line &&
      {1'b0, watch_line} < {1'b0, aw_line} + (LINE_W + 1)'(axi_aw_o.len) + 1'b1;
  assign w_covers = WATCH && burst_line_q[head_index] + line_t'(w_done_q) == watch_line &&
      axi_w_o.strb[watch_addr_i[4:0]];

  // Watched run and its store
  logic watch_q, watch_live_q, watch_aw_q;
  logic [SLOT_W-1:0] watch_slot_q;
  logic [1:0] sent_q, sent;
  logic watch_pick;

  assign watch_pick = WATCH && run_push && watch_pick_i && !watch_q;
  assign sent = sent_q + 2'(w_fire && w_covers);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_slot_q <= '0;
      live_q <= '0;
      moved_q <= '0;
      after_watch_q <= '0;
      unanswered_q <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      w_done_q <= '0;
      watch_q <= 1'b0;
      watch_live_q <= 1'b0;
      watch_aw_q <= 1'b0;
      watch_slot_q <= '0;
      sent_q <= '0;
    end else begin
      if (move_fire) moved_q[move_slot_o] <= 1'b1;
      live_q <= (live_q & ~flushed) & ~(cpl_fire ? slot_mask_t'(1) << cpl_slot_o : '0) |
          ((run_push && run_i.first) ? slot_mask_t'(1) << run_i.slot : '0);
      if (run_push) begin
        open_q <= !run_i.last;
        open_slot_q <= run_slot;
        if (run_i.first) begin
          moved_q[run_i.slot] <= 1'b0;
          after_watch_q[run_i.slot] <= watch_q;
        end
      end
      if (open_q && flushed[open_slot_q] && !(run_push && run_i.first)) open_q <= 1'b0;

      unanswered_q <= unanswered_q + CountW'(aw_fire) - CountW'(b_fire);
      if (aw_fire) burst_tail_q <= burst_tail_q + 1'b1;
      if (w_fire) begin
        if (axi_w_o.last) begin
          burst_head_q <= burst_head_q + 1'b1;
          w_done_q <= '0;
        end else begin
          w_done_q <= w_done_q + 1'b1;
        end
      end

      if (w_fire && w_covers && sent_q != 2'd3) sent_q <= sent_q + 1'b1;
      if (watch_pick) begin
        watch_q <= 1'b1;
        watch_live_q <= 1'b1;
        watch_slot_q <= run_slot;
      end else if (watch_live_q && (flushed[watch_slot_q] ||
                                    (cpl_fire && cpl_slot_o == watch_slot_q))) begin
        watch_live_q <= 1'b0;
      end
      if (watch_q && aw_fire && aw_covers) watch_aw_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      burst_line_q[burst_tail_q[BurstIdxW-1:0]] <= aw_line;
      burst_left_q[burst_tail_q[BurstIdxW-1:0]] <= (AXI_LEN_W + 1)'(axi_aw_o.len) + 1'b1;
    end
  end

  // Bursts
  `MVU_PROVE(BurstForm, axi_aw_valid_o, axi_aw_o.id == '0 && axi_aw_o.size == 3'd5 &&
             axi_aw_o.burst == AXI_BURST_INCR && axi_aw_o.addr[4:0] == '0 &&
             (axi_aw_o.addr >> (LINE_W + 5)) == '0 &&
             {1'b0, axi_aw_o.addr[AXI_BOUNDARY_W-1:5]} + (AXI_BOUNDARY_W - 4)'(axi_aw_o.len) <
             (AXI_BOUNDARY_W - 4)'(1 << (AXI_BOUNDARY_W - 5)), clk_i, rst_ni)
  `MVU_PROVE(WritesOutstanding, 1'b1,
             unanswered_q + CountW'(axi_aw_valid_o) <= CountW'(AXI_MAX_WRITES), clk_i, rst_ni)
  `MVU_PROVE(BeatOfSentBurst, axi_w_valid_o, bursts_owed &&
             axi_w_o.last == (w_done_q + 1'b1 == burst_left_q[head_index]), clk_i, rst_ni)

  // The watched byte: once, with its data, from its live moved store, and
  // its burst ahead of the first burst of every younger store
  `MVU_PROVE(ByteOfWatchedStore, w_fire && w_covers, watch_live_q && moved_q[watch_slot_q] &&
             !flushed[watch_slot_q], clk_i, rst_ni)
  `MVU_PROVE(ByteData, w_fire && w_covers, axi_w_o.data[8*watch_addr_i[4:0]+:8] == watch_data_i,
             clk_i, rst_ni)
  `MVU_PROVE(ByteOnce, 1'b1, sent <= 2'd1, clk_i, rst_ni)
  `MVU_PROVE(ByteBeforeCompletion, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
             sent == 2'd1, clk_i, rst_ni)
  `MVU_PROVE(BurstBeforeYounger, watch_live_q && move_fire && after_watch_q[move_slot_o] &&
             live_q[move_slot_o], watch_aw_q || (aw_fire && aw_covers), clk_i, rst_ni)

  // Intake: a first run opens a store on a free slot, the other runs
  // continue the open one, and the watched byte has exactly one run
  `MVU_ASSUME(RunOpensOrContinues, run_valid_i, run_i.first == !open_q &&
              (run_i.first ? !live_q[run_i.slot] :
               run_i.slot == open_slot_q && !flushed[open_slot_q]), clk_i, rst_ni)
  `MVU_ASSUME(OnlyPickCovers, WATCH && run_valid_i && run_covers, watch_pick_i && !watch_q, clk_i,
              rst_ni)
  `MVU_ASSUME(PickCoversByte, WATCH && run_valid_i && watch_pick_i && !watch_q, run_covers &&
              watch_byte_i == run_i.vrf_byte + VRF_BYTE_W'(watch_addr_i - run_i.addr), clk_i,
              rst_ni)

  // The sequencer flushes only slots that have not moved and grants a move
  // only when asked, outside the flush cycle. Responses come only for bursts
  // sent.
  `MVU_ASSUME(FlushOnlyUnmoved, flush_i.valid, (flush_i.slots & moved_q & live_q) == '0, clk_i,
              rst_ni)
  `MVU_ASSUME(MoveWhenAsked, move_grant_i, move_req_o && !flush_i.valid, clk_i, rst_ni)
  `MVU_ASSUME(CompletionWhenAsked, cpl_grant_i, cpl_req_o, clk_i, rst_ni)
  `MVU_ASSUME(ResponseOfSentBurst, axi_b_valid_i, unanswered_q != '0, clk_i, rst_ni)

  // The witnesses follow the watched byte, so they exist only with WATCH on
  if (WATCH) begin : g_witness
    `MVU_WITNESS(ByteSent, w_fire && w_covers, clk_i, rst_ni)
    `MVU_WITNESS(WatchedStoreCompletes, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
                 clk_i, rst_ni)
    `MVU_WITNESS(YoungerBurstAfter, watch_live_q && move_fire && after_watch_q[move_slot_o], clk_i,
                 rst_ni)
  end

endmodule
