// Write channels of mvu_lsu_store against its runs, from the unit's ports.
// We follow one watched memory byte, which exactly one run covers: it must
// leave in one W beat with the register byte the run names, or in none when
// its element is masked off, and its AW must go out before the first burst
// of any younger store. Bursts use id 0, at most AXI_MAX_WRITES go
// unanswered, every W beat belongs to a burst that is sent or presented on
// AW, and a B response with an error raises the error output with its
// burst's address. A testbench binds it with WATCH off, since its memory and
// registers hold no watched byte.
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
    input logic                   run_valid_i,
    input logic                   run_ready_o,
    input mem_txn_t               run_i,
    input logic                   move_req_o,
    input logic     [ SLOT_W-1:0] move_slot_o,
    input logic                   move_grant_i,
    input logic                   cpl_req_o,
    input logic     [ SLOT_W-1:0] cpl_slot_o,
    input logic                   cpl_grant_i,
    input logic                   axi_aw_valid_o,
    input logic                   axi_aw_ready_i,
    input axi_aw_t                axi_aw_o,
    input logic                   axi_w_valid_o,
    input logic                   axi_w_ready_i,
    input axi_w_t                 axi_w_o,
    input logic                   axi_b_valid_i,
    input logic                   axi_b_ready_o,
    input axi_b_t                 axi_b_i,
    input logic                   err_valid_o,
    input logic     [PADDR_W-1:0] err_addr_o,

    // Watched byte: memory address, register byte and data, its element,
    // whether that element is active, and the pick
    input logic                  watch_pick_i,
    input logic [   PADDR_W-1:0] watch_addr_i,
    input logic [VRF_BYTE_W-1:0] watch_byte_i,
    input logic [           7:0] watch_data_i,
    input logic [ELEM_IDX_W-1:0] watch_elem_i,
    input logic                  watch_active_i
);

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [LINE_W-1:0] line_t;

  localparam int unsigned CountW = $clog2(AXI_MAX_WRITES + 1);
  localparam int unsigned BurstIdxW = $clog2(AXI_MAX_WRITES);
  localparam int unsigned PosW = 16;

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

  // Segment runs. Positions count field elements in memory order, segment
  // by segment, and a run's last field follows from its first and last segment.
  logic [3:0] run_fields;
  logic [PosW-1:0] seg_start, seg_last_base, seg_end;
  logic [VRF_BYTE_W:0] seg_byte;
  logic seg_form;

  assign run_fields = 4'(run_i.seg_nf) + 1'b1;
  assign seg_start = PosW'(run_i.seg_first >> run_i.eew) * PosW'(run_fields) +
      PosW'(run_i.seg_field);
  assign seg_last_base = PosW'(run_i.seg_last >> run_i.eew) * PosW'(run_fields);
  assign seg_end = seg_start + PosW'(run_i.nbytes >> run_i.eew);
  assign seg_byte = (VRF_BYTE_W + 1)'({run_i.vreg, 6'b0}) +
      ((VRF_BYTE_W + 1)'(run_i.seg_field) << (4'(run_i.seg_step) + 4'd6)) +
      (VRF_BYTE_W + 1)'(run_i.seg_first);
  assign seg_form = run_i.seg_nf != '0 && (run_fields << run_i.seg_step) <= 5'd8 &&
      (run_i.vreg[1:0] & ((2'd1 << run_i.seg_step) - 1'b1)) == '0 &&
      6'(run_i.vreg) + (6'(run_fields) << run_i.seg_step) <= 6'(NUM_VREGS) &&
      run_i.seg_field <= run_i.seg_nf && run_i.seg_first <= run_i.seg_last &&
      {1'b0, run_i.seg_last} + (9'd1 << run_i.eew) <= (9'd64 << run_i.seg_step) &&
      (run_i.seg_first & ((8'd1 << run_i.eew) - 1'b1)) == '0 &&
      (run_i.seg_last & ((8'd1 << run_i.eew) - 1'b1)) == '0 &&
      (run_i.nbytes & ((TXN_BYTES_W'(1) << run_i.eew) - 1'b1)) == '0 &&
      (run_i.addr[2:0] & ((3'd1 << run_i.eew) - 1'b1)) == '0 &&
      seg_byte == (VRF_BYTE_W + 1)'(run_i.vrf_byte) && seg_end > seg_last_base &&
      seg_end <= seg_last_base + PosW'(run_fields);

  // The watched register byte in a run: the offset from the run's address of
  // the memory byte it goes to, and its element in its register group
  logic byte_covered;
  logic [PosW-1:0] run_offset;
  logic [ELEM_IDX_W-1:0] run_elem;

  always_comb begin
    logic [VRF_BYTE_W:0] field_rel;
    logic [4:0] field;
    logic [7:0] field_off;
    logic [8:0] seg_delta;
    logic [PosW-1:0] position;

    byte_covered = 1'b0;
    run_offset = PosW'({1'b0, watch_byte_i} - {1'b0, run_i.vrf_byte});
    run_elem = ELEM_IDX_W'(({1'b0, watch_byte_i} - {1'b0, run_i.vreg, 6'b0}) >> run_i.eew);
    field_rel = {1'b0, watch_byte_i} - {1'b0, run_i.vreg, 6'b0};
    field = 5'(field_rel[VRF_BYTE_W-1:0] >> (4'(run_i.seg_step) + 4'd6));
    field_off = field_rel[7:0] & 8'((9'd64 << run_i.seg_step) - 1'b1);
    seg_delta = {1'b0, field_off} - {1'b0, run_i.seg_first};
    position = PosW'(seg_delta[7:0] >> run_i.eew) * PosW'(run_fields) + PosW'(field);
    if (run_i.seg) begin
      run_offset = ((position - PosW'(run_i.seg_field)) << run_i.eew) +
          PosW'(seg_delta[7:0] & ((8'd1 << run_i.eew) - 1'b1));
      run_elem = ELEM_IDX_W'(field_off >> run_i.eew);
      byte_covered = !field_rel[VRF_BYTE_W] && field <= 5'(run_i.seg_nf) && !seg_delta[8] &&
          position >= PosW'(run_i.seg_field) && run_offset < PosW'(run_i.nbytes);
    end else begin
      byte_covered = watch_byte_i >= run_i.vrf_byte && run_offset < PosW'(run_i.nbytes);
    end
  end

  // Stores by slot
  logic open_q;
  logic [SLOT_W-1:0] open_slot_q;
  slot_mask_t live_q, moved_q, after_watch_q, flushed;

  // The open store: what its runs share, and for a segment store the
  // position after its last element
  logic open_masked_q, open_seg_q, open_started_q;
  vsew_e open_eew_q;
  logic [VREG_W-1:0] open_vreg_q;
  logic [2:0] open_nf_q;
  logic [1:0] open_step_q;
  logic [PosW-1:0] open_end_q;
  logic open_whole_q;
  logic seg_follows;

  assign seg_follows = seg_start == open_end_q ||
      (open_whole_q && run_i.seg_field == '0 && seg_start > open_end_q);

  // The register that the watched group's mask bits count from, as the
  // store's first run from that group names it
  logic group_vreg_valid_q, run_touches_group;
  logic [  VREG_W-1:0] group_vreg_q;
  logic [VRF_BYTE_W:0] run_last_byte;

  assign run_last_byte = {1'b0, run_i.vrf_byte} + (VRF_BYTE_W + 1)'(run_i.nbytes) - 1'b1;
  assign run_touches_group = !run_i.seg && run_i.nbytes != '0 &&
      run_i.vrf_byte[VRF_BYTE_W-1:5] <= watch_byte_i[VRF_BYTE_W-1:5] &&
      {1'b0, watch_byte_i[VRF_BYTE_W-1:5]} <= run_last_byte[VRF_BYTE_W:5];

  assign run_slot = run_i.first ? run_i.slot : open_slot_q;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      flushed[slot] = flush_i.valid && flush_i.slots[slot];
    end
  end

  // Bursts sent and not yet answered, and those still owed W beats, in order.
  // W beats may run ahead of their AW transfer while the AW is presented.
  // The W side is then at the AW side, or one burst past it once such a
  // burst has sent its last beat.
  logic [CountW-1:0] unanswered_q;
  line_t burst_line_q[AXI_MAX_WRITES];
  logic [AXI_LEN_W:0] burst_left_q[AXI_MAX_WRITES];
  logic [BurstIdxW:0] burst_head_q, burst_tail_q, burst_gap;
  logic [BurstIdxW-1:0] head_index;
  logic [AXI_LEN_W:0] w_done_q, w_len;
  logic bursts_owed, w_ahead, aw_covers, w_covers;
  line_t aw_line, w_line;

  assign head_index = burst_head_q[BurstIdxW-1:0];
  assign burst_gap = burst_tail_q - burst_head_q;
  assign bursts_owed = burst_gap != '0 && burst_gap != '1;
  assign w_ahead = burst_gap == '0;
  assign aw_line = axi_aw_o.addr[LINE_W+4:5];
  assign aw_covers = aw_line <= watch_line &&
      {1'b0, watch_line} < {1'b0, aw_line} + (LINE_W + 1)'(axi_aw_o.len) + 1'b1;
  assign w_line = w_ahead ? aw_line : burst_line_q[head_index];
  assign w_len = w_ahead ? (AXI_LEN_W + 1)'(axi_aw_o.len) + 1'b1 : burst_left_q[head_index];
  assign w_covers = WATCH && w_line + line_t'(w_done_q) == watch_line &&
      axi_w_o.strb[watch_addr_i[4:0]];

  // A presented AW stays until taken
  logic aw_held_q;
  axi_aw_t aw_held_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_held_value_q <= '0;
    end else begin
      aw_held_q <= axi_aw_valid_o && !axi_aw_ready_i;
      aw_held_value_q <= axi_aw_o;
    end
  end

  // Watched run and its store
  logic watch_q, watch_live_q, watch_aw_q, watch_expect_q;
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
      open_masked_q <= 1'b0;
      open_seg_q <= 1'b0;
      open_started_q <= 1'b0;
      open_eew_q <= SEW_8;
      open_vreg_q <= '0;
      open_nf_q <= '0;
      open_step_q <= '0;
      open_end_q <= '0;
      open_whole_q <= 1'b0;
      group_vreg_valid_q <= 1'b0;
      group_vreg_q <= '0;
      unanswered_q <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      w_done_q <= '0;
      watch_q <= 1'b0;
      watch_live_q <= 1'b0;
      watch_aw_q <= 1'b0;
      watch_expect_q <= 1'b0;
      watch_slot_q <= '0;
      sent_q <= '0;
    end else begin
      if (move_fire) moved_q[move_slot_o] <= 1'b1;
      live_q <= (live_q & ~flushed) & ~(cpl_fire ? slot_mask_t'(1) << cpl_slot_o : '0) |
          ((run_push && run_i.first) ? slot_mask_t'(1) << run_i.slot : '0);
      if (run_push) begin
        open_q <= !run_i.last;
        open_slot_q <= run_slot;
        open_masked_q <= run_i.masked;
        open_seg_q <= run_i.seg;
        open_eew_q <= run_i.eew;
        open_vreg_q <= run_i.vreg;
        open_nf_q <= run_i.seg_nf;
        open_step_q <= run_i.seg_step;
        if (run_i.first) open_started_q <= 1'b0;
        if (run_i.first || !group_vreg_valid_q) begin
          group_vreg_valid_q <= run_touches_group;
          group_vreg_q <= run_i.vreg;
        end
        if (run_i.seg && run_i.nbytes != '0) begin
          open_started_q <= 1'b1;
          open_end_q <= seg_end;
          open_whole_q <= seg_end == seg_last_base + PosW'(run_fields);
        end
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
        watch_expect_q <= !run_i.masked || watch_active_i;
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
  `MVU_PROVE(AwHeld, aw_held_q, axi_aw_valid_o && axi_aw_o == aw_held_value_q, clk_i, rst_ni)
  `MVU_PROVE(
      BeatOfSentBurst, axi_w_valid_o,
      (bursts_owed || (w_ahead && axi_aw_valid_o)) && axi_w_o.last == (w_done_q + 1'b1 == w_len),
      clk_i, rst_ni)

  // The watched byte: once, with its data, from its live moved store, and
  // its burst ahead of the first burst of every younger store
  `MVU_PROVE(ByteOfWatchedStore, w_fire && w_covers,
             watch_live_q && moved_q[watch_slot_q] && !flushed[watch_slot_q], clk_i, rst_ni)
  `MVU_PROVE(ByteData, w_fire && w_covers, axi_w_o.data[8*watch_addr_i[4:0]+:8] == watch_data_i,
             clk_i, rst_ni)
  `MVU_PROVE(ByteOnce, 1'b1, sent <= 2'(watch_expect_q), clk_i, rst_ni)
  `MVU_PROVE(ByteBeforeCompletion, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
             sent == 2'(watch_expect_q), clk_i, rst_ni)
  `MVU_PROVE(BurstBeforeYounger,
             watch_live_q && move_fire && after_watch_q[move_slot_o] && live_q[move_slot_o],
             watch_aw_q || (aw_fire && aw_covers), clk_i, rst_ni)

  // Write errors: an error response raises the error output in its own
  // cycle, with the first address of the oldest unanswered burst
  logic [  BurstIdxW:0] answer_head_q;
  logic [BurstIdxW-1:0] answer_index;

  assign answer_index = answer_head_q[BurstIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_head_q <= '0;
    end else if (b_fire) begin
      answer_head_q <= answer_head_q + 1'b1;
    end
  end

  `MVU_PROVE(ErrorOfResponse, 1'b1, err_valid_o == (b_fire && axi_b_i.resp[1]), clk_i, rst_ni)
  `MVU_PROVE(ErrorAddress, err_valid_o, err_addr_o == PADDR_W'({burst_line_q[answer_index], 5'b0}),
             clk_i, rst_ni)

  // Intake: a first run opens a store on a free slot, the other runs
  // continue the open one, and the watched byte has exactly one run. A run
  // of no bytes closes its store.
  `MVU_ASSUME(RunOpensOrContinues, run_valid_i, run_i.first == !open_q &&
              (run_i.first ? !live_q[run_i.slot] :
               run_i.slot == open_slot_q && !flushed[open_slot_q]), clk_i, rst_ni)
  `MVU_ASSUME(EmptyRunCloses, run_valid_i && run_i.nbytes == '0, run_i.last, clk_i, rst_ni)
  `MVU_ASSUME(OnlyPickCovers, WATCH && run_valid_i && run_covers, watch_pick_i && !watch_q, clk_i,
              rst_ni)
  `MVU_ASSUME(PickCoversByte, WATCH && run_valid_i && watch_pick_i && !watch_q, run_covers &&
              byte_covered && watch_addr_i == run_i.addr + PADDR_W'(run_offset) &&
              watch_elem_i == run_elem, clk_i, rst_ni)

  // The runs of a store share its mask, element width and kind, and a
  // segment store also its register and field layout. Every run of a store
  // from one register group names the same register.
  `MVU_ASSUME(RunsAgree, run_valid_i && !run_i.first, run_i.masked == open_masked_q &&
              run_i.seg == open_seg_q && run_i.eew == open_eew_q && (!run_i.seg ||
              (run_i.vreg == open_vreg_q && run_i.seg_nf == open_nf_q &&
               run_i.seg_step == open_step_q)), clk_i, rst_ni)
  `MVU_ASSUME(OneVregPerGroup,
              run_valid_i && !run_i.first && run_touches_group && group_vreg_valid_q,
              run_i.vreg == group_vreg_q, clk_i, rst_ni)

  // A segment run holds whole field elements inside its fields' register
  // groups. It starts at field 0 of a segment or where the store's previous
  // run stopped, and skips only whole segments.
  `MVU_ASSUME(SegmentRunForm, run_valid_i && run_i.seg && run_i.nbytes != '0, seg_form, clk_i,
              rst_ni)
  `MVU_ASSUME(SegmentRunsFollow, run_valid_i && run_i.seg && run_i.nbytes != '0,
              (run_i.first || !open_started_q) ? run_i.seg_field == '0 : seg_follows, clk_i, rst_ni)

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
