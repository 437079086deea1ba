// Register writes of mvu_lsu_load against its runs, from the unit's ports.
// We follow one watched register byte, which must reach one write of the
// load whose run covers it, with the memory byte that run names and before
// any write of a younger load, or no write at all when its element is masked
// off. Writes come only from live loads that have made their first move, and
// an R beat with an error raises the error output with its burst's address.
// A testbench binds it with WATCH off, since its memory holds no watched byte.
`include "mvu_formal.svh"

module mvu_lsu_load_check
  import mvu_pkg::*;
#(
    parameter bit WATCH = 1'b1,
    parameter bit WITNESS_YOUNGER = 1'b1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Ports of mvu_lsu_load
    input logic                   run_valid_i,
    input logic                   run_ready_o,
    input mem_txn_t               run_i,
    input logic                   move_req_o,
    input logic     [ SLOT_W-1:0] move_slot_o,
    input logic                   move_grant_i,
    input logic                   cpl_req_o,
    input logic     [ SLOT_W-1:0] cpl_slot_o,
    input logic                   cpl_grant_i,
    input logic                   wr_valid_o,
    input logic                   wr_ready_i,
    input wr_req_t                wr_o,
    input logic                   axi_ar_valid_o,
    input logic                   axi_ar_ready_i,
    input axi_ar_t                axi_ar_o,
    input logic                   axi_r_valid_i,
    input logic                   axi_r_ready_o,
    input axi_r_t                 axi_r_i,
    input logic                   err_valid_o,
    input logic     [PADDR_W-1:0] err_addr_o,

    // Watched byte: register byte, memory address and data, its element, whether
    // that element is active, and the pick
    input logic                  watch_pick_i,
    input logic [VRF_BYTE_W-1:0] watch_byte_i,
    input logic [   PADDR_W-1:0] watch_addr_i,
    input logic [           7:0] watch_data_i,
    input logic [ELEM_IDX_W-1:0] watch_elem_i,
    input logic                  watch_active_i
);

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned LineW = PADDR_W - 5;
  localparam int unsigned PosW = 16;

  logic run_push, write_fire, cpl_fire, move_fire;
  logic [SLOT_W-1:0] run_slot;
  logic run_covers, write_covers;
  logic [GROUP_IDX_W-1:0] watch_group;
  logic [4:0] watch_lane;
  logic [PosW-1:0] run_offset;
  logic [ELEM_IDX_W-1:0] run_elem;

  assign run_push = run_valid_i && run_ready_o;
  assign write_fire = wr_valid_o && wr_ready_i;
  assign cpl_fire = cpl_req_o && cpl_grant_i;
  assign move_fire = move_req_o && move_grant_i;
  assign watch_group = watch_byte_i[VRF_BYTE_W-1:5];
  assign watch_lane = watch_byte_i[4:0];
  assign write_covers = wr_o.group == watch_group && wr_o.be[watch_lane];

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

  // The watched byte in a run: its offset from the run's address and its
  // element in its register group
  always_comb begin
    logic [VRF_BYTE_W:0] field_rel;
    logic [4:0] field;
    logic [7:0] field_off;
    logic [8:0] seg_delta;
    logic [PosW-1:0] position;

    run_covers = 1'b0;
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
      run_covers = !field_rel[VRF_BYTE_W] && field <= 5'(run_i.seg_nf) && !seg_delta[8] &&
          position >= PosW'(run_i.seg_field) && run_offset < PosW'(run_i.nbytes);
    end else begin
      run_covers = watch_byte_i >= run_i.vrf_byte && run_offset < PosW'(run_i.nbytes);
    end
  end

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

  // The open load: what its runs share, and for a segment load the position
  // after its last element
  logic open_masked_q, open_seg_q, open_started_q;
  vsew_e open_eew_q;
  logic [VREG_W-1:0] open_vreg_q;
  logic [2:0] open_nf_q;
  logic [1:0] open_step_q;
  logic [PosW-1:0] open_end_q;
  logic open_whole_q;
  logic seg_follows;

  // The register that the watched group's mask bits count from, as the
  // load's first run into that group names it
  logic group_vreg_valid_q, run_touches_group;
  logic [  VREG_W-1:0] group_vreg_q;
  logic [VRF_BYTE_W:0] run_last_byte;

  assign run_last_byte = {1'b0, run_i.vrf_byte} + (VRF_BYTE_W + 1)'(run_i.nbytes) - 1'b1;
  assign run_touches_group = !run_i.seg && run_i.nbytes != '0 &&
      run_i.vrf_byte[VRF_BYTE_W-1:5] <= watch_group &&
      {1'b0, watch_group} <= run_last_byte[VRF_BYTE_W:5];

  assign seg_follows = seg_start == open_end_q ||
      (open_whole_q && run_i.seg_field == '0 && seg_start > open_end_q);

  // Watched run and its load
  logic watch_q, watch_live_q, watch_expect_q;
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
      live_q <= '0;
      moved_q <= '0;
      covered_q <= '0;
      watch_q <= 1'b0;
      watch_live_q <= 1'b0;
      watch_expect_q <= 1'b0;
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
        watch_expect_q <= !run_i.masked || watch_active_i;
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

  // The watched byte: nothing before its run, then its data once and ahead
  // of every younger load, or never when its element is masked off
  `MVU_PROVE(NoByteBeforeRun, watch_pick && !run_i.first,
             written_q[run_slot] == '0 && !(write_fire && write_covers && wr_o.slot == run_slot),
             clk_i, rst_ni)
  `MVU_PROVE(ByteData, watch_live_q && write_fire && write_covers && wr_o.slot == watch_slot_q,
             wr_o.data[8*watch_lane+:8] == watch_data_i, clk_i, rst_ni)
  `MVU_PROVE(ByteOnce, watch_live_q, watch_written <= 2'(watch_expect_q), clk_i, rst_ni)
  `MVU_PROVE(ByteBeforeCompletion, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
             watch_written == 2'(watch_expect_q), clk_i, rst_ni)
  `MVU_PROVE(ByteBeforeYounger, watch_live_q && write_fire && after_watch_q[wr_o.slot] &&
             live_q[wr_o.slot] && wr_o.slot != watch_slot_q,
             watch_written == 2'(watch_expect_q), clk_i, rst_ni)

  // Read errors: an error beat raises the error output in its own cycle, and
  // in the next the output names the first address of the beat's burst
  logic [LineW-1:0] burst_line_q[NumIds];
  logic err_next_q;
  logic [LineW-1:0] err_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_next_q <= 1'b0;
      err_line_q <= '0;
      for (int id = 0; id < NumIds; id++) burst_line_q[id] <= '0;
    end else begin
      if (axi_ar_valid_o && axi_ar_ready_i) begin
        burst_line_q[axi_ar_o.id] <= axi_ar_o.addr[PADDR_W-1:5];
      end
      err_next_q <= err_valid_o;
      err_line_q <= burst_line_q[axi_r_i.id];
    end
  end

  `MVU_PROVE(ErrorOfBeat, 1'b1,
             err_valid_o == (axi_r_valid_i && axi_r_ready_o && axi_r_i.resp[1]), clk_i, rst_ni)
  `MVU_PROVE(ErrorAddress, err_next_q, err_addr_o == {err_line_q, 5'b0}, clk_i, rst_ni)

  // Intake: a first run opens a load on a free slot, the other runs continue
  // the open one, and one run at most of a load covers the watched byte. A
  // run of no bytes closes its load.
  `MVU_ASSUME(RunOpensOrContinues, run_valid_i, run_i.first == !open_q &&
              (run_i.first ? !live_q[run_i.slot] :
               run_i.slot == open_slot_q && !flushed[open_slot_q]), clk_i, rst_ni)
  `MVU_ASSUME(EmptyRunCloses, run_valid_i && run_i.nbytes == '0, run_i.last, clk_i, rst_ni)
  `MVU_ASSUME(OneRunPerByte, run_valid_i && run_covers, run_i.first || !covered_q[run_slot], clk_i,
              rst_ni)
  `MVU_ASSUME(PickCoversByte, WATCH && run_valid_i && watch_pick_i && !watch_q, run_covers &&
              watch_addr_i == run_i.addr + PADDR_W'(run_offset) && watch_elem_i == run_elem,
              clk_i, rst_ni)

  // The runs of a load share its mask, element width and kind, and a segment
  // load also its register and field layout
  `MVU_ASSUME(RunsAgree, run_valid_i && !run_i.first, run_i.masked == open_masked_q &&
              run_i.seg == open_seg_q && run_i.eew == open_eew_q && (!run_i.seg ||
              (run_i.vreg == open_vreg_q && run_i.seg_nf == open_nf_q &&
               run_i.seg_step == open_step_q)), clk_i, rst_ni)

  // Every run of a load into one register group names the same register, so
  // each byte of it has one element index
  `MVU_ASSUME(OneVregPerGroup,
              run_valid_i && !run_i.first && run_touches_group && group_vreg_valid_q,
              run_i.vreg == group_vreg_q, clk_i, rst_ni)

  // A segment run holds whole field elements inside its fields' register
  // groups. It starts at field 0 of a segment or where the load's previous
  // run stopped, and skips only whole segments.
  `MVU_ASSUME(SegmentRunForm, run_valid_i && run_i.seg && run_i.nbytes != '0, seg_form, clk_i,
              rst_ni)
  `MVU_ASSUME(SegmentRunsFollow, run_valid_i && run_i.seg && run_i.nbytes != '0,
              (run_i.first || !open_started_q) ? run_i.seg_field == '0 : seg_follows, clk_i, rst_ni)

  // The sequencer flushes only slots that have not moved, and grants a move
  // only when asked and outside the flush cycle
  `MVU_ASSUME(FlushOnlyUnmoved, flush_i.valid, (flush_i.slots & moved_q & live_q) == '0, clk_i,
              rst_ni)
  `MVU_ASSUME(MoveWhenAsked, move_grant_i, move_req_o && !flush_i.valid, clk_i, rst_ni)
  `MVU_ASSUME(CompletionWhenAsked, cpl_grant_i, cpl_req_o, clk_i, rst_ni)

  // The witnesses follow the watched byte, so they exist only with WATCH on.
  // A younger load writes too late for a task of segment loads alone.
  if (WATCH) begin : g_witness
    `MVU_WITNESS(ByteWritten,
                 watch_live_q && write_fire && write_covers && wr_o.slot == watch_slot_q, clk_i,
                 rst_ni)
    `MVU_WITNESS(WatchedLoadCompletes, watch_live_q && cpl_fire && cpl_slot_o == watch_slot_q,
                 clk_i, rst_ni)
  end
  if (WATCH && WITNESS_YOUNGER) begin : g_witness_younger
    `MVU_WITNESS(YoungerWritesAfter, watch_q && write_fire && after_watch_q[wr_o.slot], clk_i,
                 rst_ni)
  end

endmodule
