// Beat assembly of the store side. Runs sit in a RAM ring from intake until
// their beats are built. Once the burst stage has decided a run's bursts, its
// source groups are taken from RQ_STD into a two-group window and shifted onto
// the memory lanes, or for a segment run into a field buffer from which each
// beat is gathered one field element a cycle. Beats then wait in a short queue
// until the write address that carries them has been sent.
`include "mvu_assert.svh"

module mvu_lsu_store_beat
  import mvu_pkg::*;
#(
    parameter  int unsigned RUN_DEPTH   = 16,
    parameter  int unsigned ISSUE_DEPTH = 4,
    parameter  int unsigned MAX_BEATS   = 16,
    localparam int unsigned RunPtrW     = $clog2(RUN_DEPTH) + 1,
    localparam int unsigned IssuePtrW   = $clog2(ISSUE_DEPTH) + 1,
    localparam int unsigned BeatW       = 8
) (
    input logic clk_i,
    // Ready outputs are gated with the reset, so nothing is taken while in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Run intake
    input  logic                      run_push_i,
    // Only the fields that place a run's bytes are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_txn_t                  run_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [LSU_INSN_W-1:0] push_entry_i,
    input  logic     [ LSU_TAG_W-1:0] push_tag_i,
    output logic     [   RunPtrW-1:0] run_count_o,

    // Issue ring progress
    input logic                 issue_free_i,
    input logic [IssuePtrW-1:0] aw_decided_i,
    input logic                 aw_partial_i,
    input logic                 aw_issue_i,
    input logic [    BeatW-1:0] aw_len_i,
    input logic                 aw_sent_i,
    input logic [AXI_LEN_W-1:0] aw_sent_len_i,

    // Store entries
    input logic [LSU_INSNS-1:0] entry_live_i,
    input logic [LSU_TAG_W-1:0] entry_tag_i [LSU_INSNS],

    // Finished runs and drained entries
    output logic                  run_done_o,
    output logic [LSU_INSN_W-1:0] run_done_entry_o,
    output logic [ LSU_INSNS-1:0] beats_sent_o,

    // Store data on operand a
    input  logic  sd_opnd_valid_i,
    output logic  sd_opnd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t sd_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI write data
    output logic   axi_w_valid_o,
    input  logic   axi_w_ready_i,
    output axi_w_t axi_w_o,

    output logic idle_o
);

  localparam int unsigned RunIdxW = RunPtrW - 1;
  localparam int unsigned GroupW = GROUP_IDX_W;
  localparam int unsigned DestW = VRF_BYTE_W + 2;
  localparam int unsigned CreditW = 10;
  localparam int unsigned WriteQueueDepth = 2;
  localparam int unsigned WriteQueueCountW = $clog2(WriteQueueDepth + 1);

  typedef logic [LSU_INSN_W-1:0] entry_t;

  // Run fields for beat assembly
  typedef struct packed {
    logic [AXI_BOUNDARY_W-1:0] offset;
    logic [TXN_BYTES_W-1:0]    nbytes;
    logic [VRF_BYTE_W-1:0]     vrf_byte;
    logic                      masked;
    vsew_e                     eew;
    entry_t                    entry;
    logic [LSU_TAG_W-1:0]      tag;
    logic                      seg;
    logic [2:0]                nf;
    logic [2:0]                field;
    logic [SEG_OFFSET_W-1:0]   seg_first;
    logic [SEG_OFFSET_W-1:0]   seg_last;
  } ring_run_t;

  typedef struct packed {
    entry_t entry;
    axi_w_t beat;
  } w_item_t;

  function automatic logic [BeatW-1:0] beats_of(input logic [4:0] offset,
                                                input logic [TXN_BYTES_W-1:0] nbytes);
    logic [TXN_BYTES_W+1:0] span;
    span = (TXN_BYTES_W + 2)'(offset) + (TXN_BYTES_W + 2)'(nbytes) + 'd31;
    return (nbytes == '0) ? '0 : BeatW'(span >> 5);
  endfunction

  function automatic logic [GROUP_BYTES-1:0] lane_range(input logic [5:0] low,
                                                        input logic [5:0] high);
    logic [GROUP_BYTES:0] below_high, below_low;
    below_high = ((GROUP_BYTES + 1)'(1) << high) - 1'b1;
    below_low  = ((GROUP_BYTES + 1)'(1) << low) - 1'b1;
    return GROUP_BYTES'(below_high & ~below_low);
  endfunction

  function automatic logic [GROUP_W-1:0] byte_expand(input logic [GROUP_BYTES-1:0] bytes);
    logic [GROUP_W-1:0] expanded;
    for (int index = 0; index < GROUP_BYTES; index++) begin
      expanded[8*index+:8] = {8{bytes[index]}};
    end
    return expanded;
  endfunction

  function automatic logic [GROUP_BYTES-1:0] mask_bytes(input logic [MASK_STEP_W-1:0] mask,
                                                        input vsew_e eew);
    logic [GROUP_BYTES-1:0] bytes;
    for (int index = 0; index < GROUP_BYTES; index++) begin
      bytes[index] = mask[index>>eew];
    end
    return bytes;
  endfunction

  // Run ring. Runs up to issue_left_q have left the issue ring, and the burst
  // stage works at aw_position.
  ring_run_t push_run, beat_run;
  logic [RunPtrW-1:0] run_head_q, run_tail_q, issue_left_q;
  logic [RunPtrW-1:0] beat_next, aw_position;

  assign push_run = '{
          offset: run_i.addr[AXI_BOUNDARY_W-1:0],
          nbytes: run_i.nbytes,
          vrf_byte: run_i.vrf_byte,
          masked: run_i.masked,
          eew: run_i.eew,
          entry: push_entry_i,
          tag: push_tag_i,
          seg: run_i.seg,
          nf: run_i.seg_nf,
          field: run_i.seg_field,
          seg_first: run_i.seg_first,
          seg_last: run_i.seg_last
      };

  mvu_ram_1r1w #(
      .DEPTH(RUN_DEPTH),
      .WIDTH($bits(ring_run_t))
  ) u_ring (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(beat_next[RunIdxW-1:0]),
      .rd_data_o(beat_run),
      .wr_en_i  (run_push_i),
      .wr_addr_i(run_tail_q[RunIdxW-1:0]),
      .wr_data_i(push_run),
      .wr_mask_i('1)
  );

  assign run_count_o = run_tail_q - run_head_q;
  assign aw_position = issue_left_q + RunPtrW'(aw_decided_i);

  // Run at the head, taken once the burst stage has started on it. It does not
  // wait for its own reads to be asked because the register file holds only two
  // operands per requester, and waiting for every read of a long run would
  // stall the reads behind operands that nobody takes.
  entry_t beat_entry;
  logic beat_active, beat_left, beat_skip, beat_drop;
  logic [  BeatW-1:0] beat_q;
  logic [  BeatW-1:0] burst_beat_q;
  logic [CreditW-1:0] decided_beats_q;

  assign beat_entry  = beat_run.entry;
  assign beat_active = run_head_q != aw_position || aw_partial_i;
  // A segment run can finish its beats before its last reads are asked (for
  // fields it does not store), so the head may pass runs still in the issue
  // ring.
  logic [RunPtrW-1:0] left_ahead;

  assign left_ahead = issue_left_q - run_head_q;
  assign beat_left = left_ahead != '0 && left_ahead <= run_count_o;
  assign beat_skip = beat_run.nbytes == '0 || !entry_live_i[beat_entry] ||
      entry_tag_i[beat_entry] != beat_run.tag;

  // A skipped run is dropped only once it has left the issue ring, so its entry
  // cannot be freed and reused while a stage above still holds the run.
  assign beat_drop = beat_left && beat_skip;

  // Last two source groups
  logic window_valid_q;
  logic [GroupW-1:0] window_group_q;
  logic [GROUP_W-1:0] window_data_q, window_prev_data_q;
  logic [GROUP_BYTES-1:0] window_bytes_q, window_prev_bytes_q;

  logic [4:0] rotate;
  logic [DestW-1:0] dest_next;
  logic [GroupW-1:0] group_low, group_high, group_needed;
  logic [  TXN_BYTES_W:0] run_end_offset;
  logic [TXN_BYTES_W+1:0] beat_remaining;
  logic [5:0] lane_low, lane_high;
  logic [GROUP_BYTES-1:0] lanes, high_lanes;
  logic need_high, have_group, opnd_stale, take_group, beat_emit, beat_last, burst_last;
  logic beat_emit_main;
  logic [4:0] shift;
  logic [GROUP_W-1:0] shifted_data;
  logic [GROUP_BYTES-1:0] shifted_bytes;
  logic [AXI_BOUNDARY_W-1:5] beat_line;
  logic [GROUP_W-1:0] low_data, high_data;
  logic [GROUP_BYTES-1:0] low_bytes, high_bytes, new_bytes;
  logic [GroupW-1:0] new_group;
  axi_w_t w_new;
  logic w_queue_ready;

  always_comb begin
    rotate = beat_run.vrf_byte[4:0] - beat_run.offset[4:0];
    dest_next = DestW'(beat_run.vrf_byte) + (DestW'(beat_q) << 5) + DestW'(32) -
        DestW'(beat_run.offset[4:0]);
    group_high = GroupW'(dest_next >> 5);
    group_low = group_high - 1'b1;
    run_end_offset = (TXN_BYTES_W + 1)'(beat_run.offset[4:0]) + (TXN_BYTES_W + 1)'(beat_run.nbytes);
    beat_remaining = (TXN_BYTES_W + 2)'(run_end_offset) - ((TXN_BYTES_W + 2)'(beat_q) << 5);
    lane_low = (beat_q == '0) ? {1'b0, beat_run.offset[4:0]} : 6'd0;
    lane_high = (beat_remaining >= (TXN_BYTES_W + 2)'(GROUP_BYTES)) ? 6'(GROUP_BYTES) :
        6'(beat_remaining);
    lanes = lane_range(lane_low, lane_high);
    // Lanes from the upper group
    high_lanes = (rotate == '0) ? '0 : ~((GROUP_BYTES'(1) << (6'd32 - 6'(rotate))) - 1'b1);
    need_high = |(lanes & high_lanes);
    group_needed = need_high ? group_high : group_low;
    beat_line = beat_run.offset[AXI_BOUNDARY_W-1:5] + (AXI_BOUNDARY_W - 5)'(beat_q);
    beat_last = beat_q == beats_of(beat_run.offset[4:0], beat_run.nbytes) - 1'b1;
    burst_last = beat_last || beat_line == '1 || burst_beat_q == BeatW'(MAX_BEATS - 1);
  end

  assign new_group = sd_opnd_i.ctx[GroupW-1:0];
  assign new_bytes = beat_run.masked ? mask_bytes(sd_opnd_i.mask, beat_run.eew) : '1;

  // Segment runs. Field buffer entry {group bit 0, field} holds one source
  // group of a field with its byte enables. Groups come in read order, and the
  // buffer takes those of at most one group number ahead of the element being
  // gathered.
  localparam int unsigned FieldEntries = 16;

  typedef logic [3:0] fb_idx_t;

  logic in_seen_q;
  logic [LSU_TAG_W-1:0] in_tag_q;
  logic [3:0] in_group_q, in_group;
  logic [2:0] in_field_q, in_field;
  logic in_keep, field_want, field_stale, field_take;

  logic sg_started_q;
  logic [2:0] sg_field_q, sg_field;
  logic [SEG_OFFSET_W-1:0] sg_off_q, sg_off;
  logic [4:0] sg_lane_q, sg_lane;
  logic [TXN_BYTES_W-1:0] sg_left_q, sg_left;
  logic [3:0] sg_size;
  logic [5:0] sg_lane_end;
  logic [2:0] sg_group;
  logic sg_loaded, sg_read;

  logic m_valid_q, m_beat_end_q, m_run_end_q, m_advance, seg_emit;
  logic [4:0] m_rot_q;
  logic [GROUP_BYTES-1:0] m_lanes_q;
  logic [GROUP_W-1:0] field_data;
  logic [GROUP_BYTES-1:0] field_bytes;
  logic seg_active;

  assign seg_active = beat_active && !beat_skip && beat_run.seg;

  // The intake position continues from the previous run of the same store
  // unless this run starts past it.
  assign in_keep = in_seen_q && in_tag_q == beat_run.tag &&
      (in_group_q > 4'(beat_run.seg_first[7:5]) ||
       (in_group_q == 4'(beat_run.seg_first[7:5]) && in_field_q != '0));
  assign in_group = in_keep ? in_group_q : 4'(beat_run.seg_first[7:5]);
  assign in_field = in_keep ? in_field_q : '0;
  assign field_want = seg_active && in_group <= 4'(beat_run.seg_last[7:5]) &&
      in_group <= 4'(sg_group) + 1'b1;
  assign field_stale = field_want && sd_opnd_valid_i &&
      sd_opnd_i.ctx[CTX_W-1-:LSU_TAG_W] != beat_run.tag;
  assign field_take = field_want && sd_opnd_valid_i && !field_stale;

  // Element walk, one per cycle
  assign sg_field = sg_started_q ? sg_field_q : beat_run.field;
  assign sg_off = sg_started_q ? sg_off_q : beat_run.seg_first;
  assign sg_lane = sg_started_q ? sg_lane_q : beat_run.offset[4:0];
  assign sg_left = sg_started_q ? sg_left_q : beat_run.nbytes;
  assign sg_size = 4'd1 << beat_run.eew;
  assign sg_lane_end = 6'(sg_lane) + 6'(sg_size);
  assign sg_group = sg_off[7:5];
  assign sg_loaded = {1'b0, sg_group, sg_field} < {in_group, in_field};
  // The last beat of a run waits until the run has asked for all its reads, so
  // the store completes with no read of its own still to come.
  assign m_advance = seg_active && m_valid_q && (!m_beat_end_q ||
      (decided_beats_q != '0 && w_queue_ready && (!m_run_end_q || beat_left)));
  assign seg_emit = m_advance && m_beat_end_q;
  assign sg_read = seg_active && sg_left != '0 && sg_loaded && (!m_valid_q || m_advance);
  assign shift = beat_run.seg ? m_rot_q : rotate;

  mvu_ram_1r1w #(
      .DEPTH(FieldEntries),
      .WIDTH(GROUP_W + GROUP_BYTES)
  ) u_fields (
      .clk_i    (clk_i),
      .rd_en_i  (sg_read),
      .rd_addr_i({sg_group[0], sg_field}),
      .rd_data_o({field_bytes, field_data}),
      .wr_en_i  (field_take),
      .wr_addr_i({in_group[0], in_field}),
      .wr_data_i({new_bytes, sd_opnd_i.a}),
      .wr_mask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seen_q <= 1'b0;
      in_tag_q <= '0;
      in_group_q <= '0;
      in_field_q <= '0;
      sg_started_q <= 1'b0;
      sg_field_q <= '0;
      sg_off_q <= '0;
      sg_lane_q <= '0;
      sg_left_q <= '0;
      m_valid_q <= 1'b0;
      m_beat_end_q <= 1'b0;
      m_run_end_q <= 1'b0;
      m_rot_q <= '0;
      m_lanes_q <= '0;
    end else begin
      if (field_take) begin
        in_seen_q  <= 1'b1;
        in_tag_q   <= beat_run.tag;
        in_group_q <= in_field == beat_run.nf ? in_group + 1'b1 : in_group;
        in_field_q <= in_field == beat_run.nf ? '0 : in_field + 1'b1;
      end

      if (run_done_o) begin
        sg_started_q <= 1'b0;
        m_valid_q <= 1'b0;
      end else begin
        if (sg_read) begin
          sg_started_q <= 1'b1;
          sg_field_q <= sg_field == beat_run.nf ? '0 : sg_field + 1'b1;
          sg_off_q <= sg_field == beat_run.nf ? sg_off + SEG_OFFSET_W'(sg_size) : sg_off;
          sg_lane_q <= sg_lane_end[4:0];
          sg_left_q <= sg_left - TXN_BYTES_W'(sg_size);
          m_valid_q <= 1'b1;
          m_beat_end_q <= sg_lane_end[5] || sg_left == TXN_BYTES_W'(sg_size);
          m_run_end_q <= sg_left == TXN_BYTES_W'(sg_size);
          m_rot_q <= sg_off[4:0] - sg_lane;
          m_lanes_q <= lane_range({1'b0, sg_lane}, sg_lane_end);
        end else if (m_advance) begin
          m_valid_q <= 1'b0;
        end
      end
    end
  end

  assign have_group = window_valid_q && window_group_q == group_needed;
  assign opnd_stale = beat_active && !beat_skip && !beat_run.seg && !have_group &&
      sd_opnd_valid_i && sd_opnd_i.ctx[CTX_W-1-:LSU_TAG_W] != beat_run.tag;
  assign take_group = beat_active && !beat_skip && !beat_run.seg && !have_group &&
      sd_opnd_valid_i && !opnd_stale;
  assign beat_emit_main = beat_active && !beat_skip && !beat_run.seg && decided_beats_q != '0 &&
      w_queue_ready && (have_group || (take_group && new_group == group_needed));
  assign beat_emit = beat_emit_main || seg_emit;
  assign beat_next = run_head_q + RunPtrW'(beat_drop || (beat_emit && beat_last));

  // Shifter sources. A segment element enters where a new operand does, so the
  // field buffer adds one mux level in front of the shifter and no register.
  logic [GROUP_W-1:0] in_data;
  logic [GROUP_BYTES-1:0] in_bytes;
  logic low_from_in, low_from_prev;

  assign in_data = beat_run.seg ? field_data : sd_opnd_i.a;
  assign in_bytes = beat_run.seg ? field_bytes : new_bytes;
  assign low_from_in = beat_run.seg || (take_group && !need_high);
  assign low_from_prev = !beat_run.seg && !take_group && need_high;

  // Beat bytes from the shifter
  logic [GROUP_BYTES-1:0] new_lanes, kept_lanes;

  assign new_lanes  = beat_run.seg ? m_lanes_q : lanes;
  assign kept_lanes = beat_run.seg ? ~m_lanes_q : '0;

  always_comb begin
    high_data = (beat_run.seg || take_group) ? in_data : window_data_q;
    high_bytes = (beat_run.seg || take_group) ? in_bytes : window_bytes_q;
    low_data = low_from_in ? in_data : (low_from_prev ? window_prev_data_q : window_data_q);
    low_bytes = low_from_in ? in_bytes : (low_from_prev ? window_prev_bytes_q : window_bytes_q);
    shifted_data = GROUP_W'({high_data, low_data} >> (8 * int'(shift)));
    shifted_bytes = GROUP_BYTES'({high_bytes, low_bytes} >> shift);
    w_new.data = (window_data_q & byte_expand(kept_lanes)) |
        (shifted_data & ~byte_expand(kept_lanes));
    w_new.strb = (beat_run.seg ? window_bytes_q : '0) | (shifted_bytes & new_lanes);
    w_new.last = burst_last;
  end

  assign sd_opnd_ready_o = rst_ni && (opnd_stale || take_group || field_stale || field_take);
  assign run_done_o = beat_drop || (beat_emit && beat_last);
  assign run_done_entry_o = beat_entry;

  // Write data queue
  logic w_queue_valid;
  logic [WriteQueueCountW-1:0] w_queue_count;
  w_item_t w_queue_head;
  logic w_send;
  logic [CreditW-1:0] sent_credit_q;
  logic [WriteQueueCountW-1:0] queued_q[LSU_INSNS];

  mvu_fifo #(
      .DEPTH (WriteQueueDepth),
      .data_t(w_item_t)
  ) u_w_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(beat_emit),
      .push_ready_o(w_queue_ready),
      .push_data_i ({beat_entry, w_new}),
      .pop_valid_o (w_queue_valid),
      .pop_ready_i (w_send),
      .pop_data_o  (w_queue_head),
      .count_o     (w_queue_count)
  );

  assign axi_w_valid_o = w_queue_valid && sent_credit_q != '0;
  assign axi_w_o = w_queue_head.beat;
  assign w_send = axi_w_valid_o && axi_w_ready_i;

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      beats_sent_o[index] = queued_q[index] == '0 ||
          (queued_q[index] == 1 && w_send && w_queue_head.entry == entry_t'(index));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_head_q <= '0;
      run_tail_q <= '0;
      issue_left_q <= '0;
      beat_q <= '0;
      burst_beat_q <= '0;
      decided_beats_q <= '0;
      sent_credit_q <= '0;
      window_valid_q <= 1'b0;
      window_group_q <= '0;
      window_bytes_q <= '0;
      window_prev_bytes_q <= '0;
      for (int index = 0; index < LSU_INSNS; index++) begin
        queued_q[index] <= '0;
      end
    end else begin
      run_head_q <= beat_next;
      if (run_push_i) begin
        run_tail_q <= run_tail_q + 1'b1;
      end
      if (issue_free_i) begin
        issue_left_q <= issue_left_q + 1'b1;
      end

      decided_beats_q <= decided_beats_q + (aw_issue_i ? CreditW'(aw_len_i) : '0) -
          CreditW'(beat_emit);
      sent_credit_q <= sent_credit_q + (aw_sent_i ? CreditW'(aw_sent_len_i) + 1'b1 : '0) -
          CreditW'(w_send);
      for (int index = 0; index < LSU_INSNS; index++) begin
        queued_q[index] <= queued_q[index] +
            WriteQueueCountW'(beat_emit && beat_entry == entry_t'(index)) -
            WriteQueueCountW'(w_send && w_queue_head.entry == entry_t'(index));
      end

      if (run_done_o) begin
        beat_q <= '0;
        burst_beat_q <= '0;
        window_valid_q <= 1'b0;
        window_bytes_q <= '0;
      end else begin
        if (beat_emit) begin
          beat_q <= beat_q + 1'b1;
          burst_beat_q <= burst_last ? '0 : burst_beat_q + 1'b1;
        end
        if (take_group) begin
          window_valid_q <= 1'b1;
          window_group_q <= new_group;
          window_bytes_q <= new_bytes;
          window_prev_bytes_q <= window_bytes_q;
        end else if (seg_emit) begin
          window_bytes_q <= '0;
        end else if (m_advance) begin
          window_bytes_q <= w_new.strb;
        end
      end
    end
  end

  // Segment beat gather
  always_ff @(posedge clk_i) begin
    if (take_group) begin
      window_data_q <= sd_opnd_i.a;
      window_prev_data_q <= window_data_q;
    end else if (m_advance) begin
      window_data_q <= w_new.data;
    end
  end

  assign idle_o = run_count_o == '0 && !w_queue_valid;


  `MVU_ASSERT_STABLE(WStable, axi_w_valid_o, axi_w_ready_i, axi_w_o, clk_i, rst_ni)
  `MVU_ASSERT(WriteQueueCount, w_queue_count <= WriteQueueCountW'(WriteQueueDepth), clk_i, rst_ni)
  `MVU_ASSERT(WriteWithinBurst, w_send |-> sent_credit_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(HeadBehindBursts,
              RunPtrW'(run_tail_q - run_head_q) >= RunPtrW'(run_tail_q - aw_position), clk_i,
              rst_ni)
  `MVU_ASSERT(SegmentBeatDecided, seg_emit |-> beat_active && beat_run.seg, clk_i, rst_ni)
  `MVU_ASSERT(
      GroupsInOrder,
      take_group |-> new_group == (window_valid_q ? window_group_q + 1'b1 : beat_run.vrf_byte[VRF_BYTE_W-1:5]),
      clk_i, rst_ni)

endmodule
