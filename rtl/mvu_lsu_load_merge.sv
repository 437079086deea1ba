// Reorder buffer and merge of the load side. Read beats land in the buffer slot
// their burst reserved, and we drain it in run order, one beat a cycle,
// rotating each beat onto its register bytes and merging it into groups for the
// permission check and the write. A segment run is taken one field element a
// cycle instead, into a field buffer of two groups per field that empties field
// by field once the elements move on or the load closes.
`include "mvu_assert.svh"

module mvu_lsu_load_merge
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 64,
    parameter int unsigned RUN_DEPTH = 32,
    parameter int unsigned BEAT_W = 8,
    localparam int unsigned RobIdxW = $clog2(ROB_DEPTH),
    localparam int unsigned RunIdxW = $clog2(RUN_DEPTH),
    localparam int unsigned RunPtrW = RunIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Run ring and load table
    input logic                      run_push_i,
    input logic     [   RunPtrW-1:0] run_tail_i,
    // Only some fields of a run are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_txn_t                  run_push_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [LSU_INSN_W-1:0] run_push_entry_i,
    input logic     [ LSU_TAG_W-1:0] run_push_tag_i,
    input logic     [    BEAT_W-1:0] run_issued_i    [RUN_DEPTH],
    input logic     [ RUN_DEPTH-1:0] run_ar_done_i,
    input logic     [ RUN_DEPTH-1:0] run_reuse_i,
    input logic     [ LSU_INSNS-1:0] entry_live_i,
    input logic     [ LSU_TAG_W-1:0] entry_tag_i     [LSU_INSNS],

    // Reorder buffer
    input  logic               rob_write_i,
    input  logic [RobIdxW-1:0] rob_write_index_i,
    input  logic [GROUP_W-1:0] rob_write_data_i,
    output logic               rob_pop_o,

    // Run retired by merge
    output logic                  run_retire_o,
    output logic [LSU_INSN_W-1:0] run_retire_entry_o,

    // Merged groups
    output logic                   group_valid_o,
    input  logic                   group_pop_i,
    output logic                   group_write_o,
    output logic                   group_done_o,
    output logic                   group_final_o,
    output logic [GROUP_IDX_W-1:0] group_index_o,
    output logic [    GROUP_W-1:0] group_data_o,
    output logic [GROUP_BYTES-1:0] group_bytes_o,
    output logic [ LSU_INSN_W-1:0] group_entry_o,
    output logic [  LSU_TAG_W-1:0] group_tag_o
);

  localparam int unsigned GroupW = GROUP_IDX_W;
  localparam int unsigned DestW = VRF_BYTE_W + 2;

  typedef logic [RunIdxW-1:0] run_idx_t;
  typedef logic [LSU_INSN_W-1:0] entry_t;

  // Drain and merge run fields
  typedef struct packed {
    logic [4:0]              addr_low;
    logic [TXN_BYTES_W-1:0]  nbytes;
    logic [VRF_BYTE_W-1:0]   vrf_byte;
    logic                    last;
    entry_t                  entry;
    logic [LSU_TAG_W-1:0]    tag;
    logic                    seg;
    vsew_e                   eew;
    logic [VREG_W-1:0]       vreg;
    logic [2:0]              nf;
    logic [1:0]              step;
    logic [2:0]              field;
    logic [SEG_OFFSET_W-1:0] seg_first;
  } ring_run_t;

  // Drained beat or run end
  typedef struct packed {
    ring_run_t         run;
    logic [BEAT_W-1:0] beat;
    logic              has_data;
    logic              run_end;
  } beat_meta_t;

  typedef struct packed {
    beat_meta_t         meta;
    logic [GROUP_W-1:0] data;
  } beat_item_t;

  typedef struct packed {
    logic                   write;
    logic                   done;
    logic                   closed;
    logic [GroupW-1:0]      group;
    logic [GROUP_W-1:0]     data;
    logic [GROUP_BYTES-1:0] bytes;
    entry_t                 entry;
    logic [LSU_TAG_W-1:0]   tag;
  } group_item_t;

  function automatic logic [BEAT_W-1:0] beats_of(input logic [4:0] offset,
                                                 input logic [TXN_BYTES_W-1:0] nbytes);
    logic [TXN_BYTES_W+1:0] span;
    span = (TXN_BYTES_W + 2)'(offset) + (TXN_BYTES_W + 2)'(nbytes) + 'd31;
    return (nbytes == '0) ? '0 : BEAT_W'(span >> 5);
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

  // Byte rotate, log stages
  function automatic logic [GROUP_W-1:0] rotate_down(input logic [GROUP_W-1:0] data,
                                                     input logic [4:0] amount);
    logic [GROUP_W-1:0] value;
    value = data;
    if (amount[0]) value = {value[7:0], value[GROUP_W-1:8]};
    if (amount[1]) value = {value[15:0], value[GROUP_W-1:16]};
    if (amount[2]) value = {value[31:0], value[GROUP_W-1:32]};
    if (amount[3]) value = {value[63:0], value[GROUP_W-1:64]};
    if (amount[4]) value = {value[127:0], value[GROUP_W-1:128]};
    return value;
  endfunction

  // Reorder buffer state
  logic [ROB_DEPTH-1:0] rob_valid_q;
  logic [  RobIdxW-1:0] rob_head_q;
  logic [  RunPtrW-1:0] run_drain_q;

  // Run ring. A run becomes visible to the drain one cycle after its write
  // because the RAM returns the old word when read and written together.
  ring_run_t push_run, drain_run;
  logic [RunPtrW-1:0] tail_seen_q, run_drain_next;

  assign push_run = '{
          addr_low: run_push_data_i.addr[4:0],
          nbytes: run_push_data_i.nbytes,
          vrf_byte: run_push_data_i.vrf_byte,
          last: run_push_data_i.last,
          entry: run_push_entry_i,
          tag: run_push_tag_i,
          seg: run_push_data_i.seg,
          eew: run_push_data_i.eew,
          vreg: run_push_data_i.vreg,
          nf: run_push_data_i.seg_nf,
          step: run_push_data_i.seg_step,
          field: run_push_data_i.seg_field,
          seg_first: run_push_data_i.seg_first
      };

  mvu_ram_1r1w #(
      .DEPTH(RUN_DEPTH),
      .WIDTH($bits(ring_run_t))
  ) u_ring (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(run_drain_next[RunIdxW-1:0]),
      .rd_data_o(drain_run),
      .wr_en_i  (run_push_i),
      .wr_addr_i(run_tail_i[RunIdxW-1:0]),
      .wr_data_i(push_run),
      .wr_mask_i('1)
  );

  // Reorder buffer drain read
  run_idx_t drain_idx;
  entry_t   drain_entry;
  logic drain_active, drain_dead, drain_wait;
  logic [BEAT_W-1:0] drain_beat_q, drain_total;
  logic beat_credit, drain_read, drain_event, drain_repeat, drain_run_end;
  logic meta_valid_q;
  beat_meta_t meta_q;
  logic [GROUP_W-1:0] rob_data;
  logic beat_pop;
  logic beat_valid;
  beat_item_t beat_head;

  assign drain_idx = run_drain_q[RunIdxW-1:0];
  assign drain_entry = drain_run.entry;
  assign drain_active = run_drain_q != tail_seen_q;
  assign drain_dead = !entry_live_i[drain_entry] || entry_tag_i[drain_entry] != drain_run.tag;
  assign drain_wait = drain_dead && !run_ar_done_i[drain_idx];
  assign drain_total = drain_dead ? run_issued_i[drain_idx] : beats_of(
      drain_run.addr_low, drain_run.nbytes
  );
  // The RAM holds its read data until the next read, so a beat waits for the
  // merge on the RAM output and the next read goes out once it leaves.
  assign beat_credit = !meta_valid_q || beat_pop;
  assign drain_event = drain_active && !drain_wait && beat_credit && drain_beat_q == drain_total;
  assign drain_read = drain_active && !drain_wait && beat_credit && drain_total != '0 &&
      drain_beat_q < run_issued_i[drain_idx] && rob_valid_q[rob_head_q];
  // A run that shares its predecessor's line takes the beat still on the RAM
  // output because nothing else reads the buffer in between.
  assign drain_repeat = drain_active && !drain_dead && beat_credit && run_ar_done_i[drain_idx] &&
      run_reuse_i[drain_idx];
  assign drain_run_end = drain_event || drain_repeat ||
      (drain_read && drain_beat_q == drain_total - 1'b1);
  assign run_drain_next = run_drain_q + RunPtrW'(drain_run_end);

  mvu_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(GROUP_W)
  ) u_rob (
      .clk_i    (clk_i),
      .rd_en_i  (drain_read),
      .rd_addr_i(rob_head_q),
      .rd_data_o(rob_data),
      .wr_en_i  (rob_write_i),
      .wr_addr_i(rob_write_index_i),
      .wr_data_i(rob_write_data_i),
      .wr_mask_i('1)
  );

  assign beat_valid = meta_valid_q;
  assign beat_head  = {meta_q, rob_data};

  // Realign onto register bytes
  ring_run_t merge_run;
  entry_t merge_entry;
  logic [LSU_TAG_W-1:0] merge_tag;
  logic merge_live;
  logic acc_valid_q;
  logic [GroupW-1:0] acc_group_q;
  logic [GROUP_W-1:0] acc_data_q;
  logic [GROUP_BYTES-1:0] acc_bytes_q;
  logic finish_q;
  entry_t finish_entry_q;
  logic [LSU_TAG_W-1:0] finish_tag_q;

  logic [4:0] rotate;
  logic [DestW-1:0] dest_next;
  logic [GroupW-1:0] group_low, group_high;
  logic [  TXN_BYTES_W:0] run_end_offset;
  logic [TXN_BYTES_W+1:0] beat_remaining;
  logic [5:0] lane_low, lane_high;
  logic [GROUP_BYTES-1:0] lanes, lanes_rotated, low_bytes, high_bytes, low_positions;
  logic [GROUP_W-1:0] data_rotated;
  logic [2*GROUP_BYTES-1:0] lanes_twice;

  assign merge_run   = beat_head.meta.run;
  assign merge_entry = merge_run.entry;
  assign merge_tag   = merge_run.tag;
  assign merge_live  = entry_live_i[merge_entry] && entry_tag_i[merge_entry] == merge_tag;

  // Segment field element
  logic sg_started_q;
  logic [2:0] sg_field_q, sg_field;
  logic [SEG_OFFSET_W-1:0] sg_off_q, sg_off;
  logic [4:0] sg_lane_q, sg_lane;
  logic [TXN_BYTES_W-1:0] sg_left_q, sg_left;
  logic [3:0] sg_size;
  logic [5:0] sg_lane_end;
  logic [2:0] sg_group;
  logic seg_beat;

  assign seg_beat = beat_valid && merge_live && merge_run.seg && !finish_q;
  assign sg_field = sg_started_q ? sg_field_q : merge_run.field;
  assign sg_off = sg_started_q ? sg_off_q : merge_run.seg_first;
  assign sg_lane = sg_started_q ? sg_lane_q : merge_run.addr_low;
  assign sg_left = sg_started_q ? sg_left_q : merge_run.nbytes;
  assign sg_size = 4'd1 << merge_run.eew;
  assign sg_lane_end = 6'(sg_lane) + 6'(sg_size);
  assign sg_group = sg_off[7:5];

  always_comb begin
    rotate = merge_run.seg ? sg_off[4:0] - sg_lane : merge_run.vrf_byte[4:0] - merge_run.addr_low;
    dest_next = DestW'(merge_run.vrf_byte) + (DestW'(beat_head.meta.beat) << 5) + DestW'(32) -
        DestW'(merge_run.addr_low);
    group_high = GroupW'(dest_next >> 5);
    group_low = group_high - 1'b1;
    run_end_offset = (TXN_BYTES_W + 1)'(merge_run.addr_low) + (TXN_BYTES_W + 1)'(merge_run.nbytes);
    beat_remaining = (TXN_BYTES_W + 2)'(run_end_offset) -
        ((TXN_BYTES_W + 2)'(beat_head.meta.beat) << 5);
    lane_low = (beat_head.meta.beat == '0) ? {1'b0, merge_run.addr_low} : 6'd0;
    lane_high = (beat_remaining >= (TXN_BYTES_W + 2)'(GROUP_BYTES)) ? 6'(GROUP_BYTES) :
        6'(beat_remaining);
    lanes = lane_range(lane_low, lane_high);
    lanes_twice = {lanes, lanes};
    data_rotated = rotate_down(beat_head.data, 5'(-rotate));
    lanes_rotated = GROUP_BYTES'(lanes_twice >> (GROUP_BYTES - int'(rotate)));
    low_positions = ~((GROUP_BYTES'(1) << rotate) - 1'b1);
    low_bytes = lanes_rotated & low_positions;
    high_bytes = lanes_rotated & ~low_positions;
  end

  // Merge decisions. A beat may close the held group (its lower part lands in a
  // later group) or the group its lower part completes (its upper part starts
  // the next one). When both happen the beat waits a cycle.
  logic group_ready, main_ready;
  logic emit;
  group_item_t emit_item;
  logic acc_next_valid;
  logic [GroupW-1:0] acc_next_group;
  logic [GROUP_W-1:0] acc_next_data;
  logic [GROUP_BYTES-1:0] acc_next_bytes;
  logic finish_next;
  logic main_pop;

  // Byte selects, held or beat
  logic [GROUP_BYTES-1:0] emit_from_beat, acc_from_beat;

  always_comb begin
    logic step_valid;
    logic [GroupW-1:0] step_group;
    logic [GROUP_BYTES-1:0] step_from_beat;
    logic [GROUP_BYTES-1:0] step_bytes;
    logic close_held, close_low, closing;

    main_pop = 1'b0;
    emit = 1'b0;
    emit_item = '0;
    emit_item.entry = merge_entry;
    emit_item.tag = merge_tag;
    acc_next_valid = acc_valid_q;
    acc_next_group = acc_group_q;
    acc_next_bytes = acc_bytes_q;
    finish_next = finish_q;
    step_valid = acc_valid_q;
    step_group = acc_group_q;
    step_from_beat = '0;
    emit_from_beat = '0;
    acc_from_beat = '0;
    step_bytes = acc_bytes_q;
    close_held = beat_head.meta.has_data && |low_bytes && acc_valid_q && acc_group_q != group_low;
    close_low = beat_head.meta.has_data && |high_bytes && (|low_bytes || acc_valid_q) &&
        (|low_bytes ? group_low : acc_group_q) != group_high;
    closing = beat_head.meta.run_end && merge_run.last;

    if (finish_q) begin
      // Closing beat, second write
      emit_item.entry = finish_entry_q;
      emit_item.tag   = finish_tag_q;
      emit_item.write = acc_valid_q;
      emit_item.done  = 1'b1;
      emit_item.group = acc_group_q;
      emit_item.bytes = acc_bytes_q;
      if (main_ready) begin
        emit = 1'b1;
        finish_next = 1'b0;
        acc_next_valid = 1'b0;
      end
    end else if (beat_valid && !merge_live) begin
      main_pop = 1'b1;
      acc_next_valid = 1'b0;
    end else if (beat_valid && main_ready && !merge_run.seg) begin
      if (close_held && close_low) begin
        emit = 1'b1;
        emit_item.write = 1'b1;
        emit_item.group = acc_group_q;
        emit_item.bytes = acc_bytes_q;
        acc_next_valid = 1'b0;
      end else begin
        main_pop = 1'b1;
        if (close_held) begin
          emit = 1'b1;
          emit_item.write = 1'b1;
          emit_item.group = acc_group_q;
          emit_item.bytes = acc_bytes_q;
          step_valid = 1'b0;
        end
        if (beat_head.meta.has_data && |low_bytes) begin
          step_from_beat = step_valid ? (step_from_beat | low_bytes) : '1;
          step_bytes = step_valid ? step_bytes : '0;
          step_bytes = step_bytes | low_bytes;
          step_group = group_low;
          step_valid = 1'b1;
        end
        if (close_low) begin
          emit = 1'b1;
          emit_item.write = 1'b1;
          emit_item.group = step_group;
          emit_from_beat = step_from_beat;
          emit_item.bytes = step_bytes;
          step_valid = 1'b0;
        end
        if (beat_head.meta.has_data && |high_bytes) begin
          step_from_beat = step_valid ? (step_from_beat | high_bytes) : '1;
          step_bytes = step_valid ? step_bytes : '0;
          step_bytes = step_bytes | high_bytes;
          step_group = group_high;
          step_valid = 1'b1;
        end
        // Full group leaves at once
        if (!emit && step_valid && (closing || step_bytes == '1)) begin
          emit = 1'b1;
          emit_item.write = 1'b1;
          emit_item.done = closing;
          emit_item.group = step_group;
          emit_from_beat = step_from_beat;
          emit_item.bytes = step_bytes;
          step_valid = 1'b0;
        end else if (closing && !emit) begin
          emit = 1'b1;
          emit_item.done = 1'b1;
        end else if (closing) begin
          finish_next = 1'b1;
        end
        acc_next_valid = step_valid;
        acc_next_group = step_group;
        acc_from_beat  = step_from_beat;
        acc_next_bytes = step_bytes;
      end
    end

    emit_item.data = (acc_data_q & ~byte_expand(emit_from_beat)) |
        (data_rotated & byte_expand(emit_from_beat));
    acc_next_data = (acc_data_q & ~byte_expand(acc_from_beat)) |
        (data_rotated & byte_expand(acc_from_beat));
  end


  // Field buffer with entry {group bit 0, field} per field group. Elements come
  // in segment and field order with only masked-off segments between them, so
  // each half keeps one byte range from the first segment written to the last.
  localparam int unsigned FieldEntries = 16;

  typedef logic [3:0] fb_idx_t;

  logic [1:0] half_valid_q;
  logic [4:0] half_low_q[2];
  logic [5:0] half_high_q[2];
  logic [2:0] half_field_q[2];

  // Load and group being filled
  logic buf_valid_q;
  entry_t buf_entry_q;
  logic [LSU_TAG_W-1:0] buf_tag_q;
  logic [2:0] buf_group_q, buf_nf_q;
  logic [1:0] buf_step_q;
  vsew_e buf_eew_q;
  logic [VREG_W-1:0] buf_vreg_q;

  // Segment load close
  logic close_q;
  entry_t close_entry_q;
  logic [LSU_TAG_W-1:0] close_tag_q;

  // Emission by group number
  logic em_active_q, em_out_valid_q, em_done_q, em_out_last_q;
  logic [2:0] em_group_q, em_field_q, em_out_field_q, em_nf_q;
  logic [1:0] em_step_q;
  vsew_e em_eew_q;
  logic [VREG_W-1:0] em_vreg_q;
  entry_t em_entry_q;
  logic [LSU_TAG_W-1:0] em_tag_q;

  logic em_busy, em_live, em_read, em_push, em_start, em_start_done;
  logic buf_mine, buf_live, close_live;
  logic sg_write, seg_pop, seg_done_emit, buf_claim, run_done_seg;
  fb_idx_t sg_entry;
  logic [5:0] em_high;
  logic [GROUP_W-1:0] fb_data;
  group_item_t em_item;

  assign em_busy = em_active_q || em_out_valid_q;
  assign em_live = entry_live_i[em_entry_q] && entry_tag_i[em_entry_q] == em_tag_q;
  assign buf_live = entry_live_i[buf_entry_q] && entry_tag_i[buf_entry_q] == buf_tag_q;
  assign close_live = entry_live_i[close_entry_q] && entry_tag_i[close_entry_q] == close_tag_q;
  assign buf_mine = buf_valid_q && buf_entry_q == merge_entry && buf_tag_q == merge_tag;
  assign sg_entry = {sg_group[0], sg_field};
  assign em_high = em_out_field_q <= half_field_q[em_group_q[0]] ? half_high_q[em_group_q[0]] :
      half_high_q[em_group_q[0]] - (6'd1 << em_eew_q);
  assign run_done_seg = sg_left == TXN_BYTES_W'(sg_size);

  // An element waits while its entries are still being emitted, and a move to
  // another group number waits for the emission before it.
  always_comb begin
    sg_write = 1'b0;
    buf_claim = 1'b0;
    em_start = 1'b0;
    em_start_done = 1'b0;
    seg_done_emit = 1'b0;
    if (close_q) begin
      if (!close_live) begin
        em_start = 1'b0;
      end else if (buf_valid_q && buf_live) begin
        em_start = !em_busy;
        em_start_done = 1'b1;
      end else begin
        seg_done_emit = !em_busy && group_ready;
      end
    end else if (seg_beat && beat_head.meta.has_data) begin
      if (!buf_mine) begin
        buf_claim = !em_busy;
        sg_write  = !em_busy;
      end else if (buf_group_q != sg_group) begin
        em_start  = !em_busy;
        buf_claim = !em_busy;
        sg_write  = !em_busy && buf_group_q[0] != sg_group[0];
      end else begin
        sg_write = !(em_busy && em_group_q[0] == sg_group[0]);
      end
    end
  end

  assign seg_pop = (sg_write && (sg_lane_end[5] || run_done_seg)) ||
      (seg_beat && !beat_head.meta.has_data && !close_q);
  assign em_read = em_active_q && (!em_out_valid_q || em_push);
  assign em_push = em_out_valid_q && group_ready;

  mvu_ram_1r1w #(
      .DEPTH(FieldEntries),
      .WIDTH(GROUP_W)
  ) u_fields (
      .clk_i    (clk_i),
      .rd_en_i  (em_read),
      .rd_addr_i({em_group_q[0], em_field_q}),
      .rd_data_o(fb_data),
      .wr_en_i  (sg_write),
      .wr_addr_i(sg_entry),
      .wr_data_i(data_rotated),
      .wr_mask_i(byte_expand(lane_range({1'b0, sg_off[4:0]}, 6'(sg_off[4:0]) + 6'(sg_size))))
  );

  always_comb begin
    em_item = '0;
    em_item.write = 1'b1;
    em_item.done = em_done_q && em_out_last_q;
    em_item.closed = 1'b1;
    em_item.group = {em_vreg_q, 1'b0} + GroupW'(em_group_q) +
        (GroupW'(em_out_field_q) << (em_step_q + 1'b1));
    em_item.data = fb_data;
    em_item.bytes = half_valid_q[em_group_q[0]] ?
        lane_range({1'b0, half_low_q[em_group_q[0]]}, em_high) : '0;
    em_item.entry = em_entry_q;
    em_item.tag = em_tag_q;
    if (seg_done_emit) begin
      em_item = '0;
      em_item.done = 1'b1;
      em_item.entry = close_entry_q;
      em_item.tag = close_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sg_started_q <= 1'b0;
      sg_field_q <= '0;
      sg_off_q <= '0;
      sg_lane_q <= '0;
      sg_left_q <= '0;
      half_valid_q <= '0;
      for (int index = 0; index < 2; index++) begin
        half_low_q[index]   <= '0;
        half_high_q[index]  <= '0;
        half_field_q[index] <= '0;
      end
      buf_valid_q <= 1'b0;
      buf_entry_q <= '0;
      buf_tag_q <= '0;
      buf_group_q <= '0;
      buf_nf_q <= '0;
      buf_step_q <= '0;
      buf_eew_q <= SEW_8;
      buf_vreg_q <= '0;
      close_q <= 1'b0;
      close_entry_q <= '0;
      close_tag_q <= '0;
      em_active_q <= 1'b0;
      em_out_valid_q <= 1'b0;
      em_done_q <= 1'b0;
      em_out_last_q <= 1'b0;
      em_group_q <= '0;
      em_field_q <= '0;
      em_out_field_q <= '0;
      em_nf_q <= '0;
      em_step_q <= '0;
      em_eew_q <= SEW_8;
      em_vreg_q <= '0;
      em_entry_q <= '0;
      em_tag_q <= '0;
    end else begin
      // Element walk
      if (beat_pop && beat_head.meta.run_end) begin
        sg_started_q <= 1'b0;
      end else if (sg_write) begin
        sg_started_q <= 1'b1;
        sg_field_q <= sg_field == merge_run.nf ? '0 : sg_field + 1'b1;
        sg_off_q <= sg_field == merge_run.nf ? sg_off + SEG_OFFSET_W'(sg_size) : sg_off;
        sg_lane_q <= sg_lane_end[4:0];
        sg_left_q <= sg_left - TXN_BYTES_W'(sg_size);
      end

      // Buffer entries
      if (buf_valid_q && !buf_live) begin
        buf_valid_q  <= 1'b0;
        half_valid_q <= '0;
      end
      if (em_push && em_out_last_q) begin
        half_valid_q[em_group_q[0]] <= 1'b0;
      end
      if (sg_write) begin
        half_valid_q[sg_group[0]] <= 1'b1;
        if (!half_valid_q[sg_group[0]] || (buf_claim && !buf_mine)) begin
          half_low_q[sg_group[0]] <= sg_off[4:0];
        end
        half_high_q[sg_group[0]]  <= 6'(sg_off[4:0]) + 6'(sg_size);
        half_field_q[sg_group[0]] <= sg_field;
      end
      if (buf_claim) begin
        buf_valid_q <= 1'b1;
        buf_entry_q <= merge_entry;
        buf_tag_q <= merge_tag;
        buf_group_q <= sg_group;
        buf_nf_q <= merge_run.nf;
        buf_step_q <= merge_run.step;
        buf_eew_q <= merge_run.eew;
        buf_vreg_q <= merge_run.vreg;
        if (!buf_mine) begin
          half_valid_q <= '0;
          half_valid_q[sg_group[0]] <= sg_write;
        end
      end
      if (em_start && em_start_done) begin
        buf_valid_q <= 1'b0;
      end

      // Closing
      if ((sg_write && run_done_seg && merge_run.last) ||
          (seg_beat && !beat_head.meta.has_data && !close_q)) begin
        close_q <= 1'b1;
        close_entry_q <= merge_entry;
        close_tag_q <= merge_tag;
      end else if (close_q && (!close_live || em_start || seg_done_emit)) begin
        close_q <= 1'b0;
      end

      // Emission
      if (em_start) begin
        em_active_q <= 1'b1;
        em_group_q <= buf_group_q;
        em_field_q <= '0;
        em_nf_q <= buf_nf_q;
        em_step_q <= buf_step_q;
        em_eew_q <= buf_eew_q;
        em_vreg_q <= buf_vreg_q;
        em_entry_q <= buf_entry_q;
        em_tag_q <= buf_tag_q;
        em_done_q <= em_start_done;
      end else if (em_busy && !em_live) begin
        em_active_q <= 1'b0;
      end else if (em_read) begin
        em_field_q <= em_field_q + 1'b1;
        if (em_field_q == em_nf_q) begin
          em_active_q <= 1'b0;
        end
      end
      if (em_busy && !em_live && !em_start) begin
        em_out_valid_q <= 1'b0;
      end else if (em_read) begin
        em_out_valid_q <= 1'b1;
        em_out_field_q <= em_field_q;
        em_out_last_q  <= em_field_q == em_nf_q;
      end else if (em_push) begin
        em_out_valid_q <= 1'b0;
      end
    end
  end

  assign main_ready = group_ready && !em_busy && !close_q;
  assign beat_pop   = main_pop || seg_pop;

  // Group queue
  logic [1:0] group_count;
  group_item_t group_head;

  mvu_fifo #(
      .DEPTH (2),
      .data_t(group_item_t)
  ) u_group_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(emit || em_push || seg_done_emit),
      .push_ready_o(group_ready),
      .push_data_i (em_push || seg_done_emit ? em_item : emit_item),
      .pop_valid_o (group_valid_o),
      .pop_ready_i (group_pop_i),
      .pop_data_o  (group_head),
      .count_o     (group_count)
  );

  // Reorder buffer and drain state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_valid_q <= '0;
      rob_head_q <= '0;
      run_drain_q <= '0;
      tail_seen_q <= '0;
      drain_beat_q <= '0;
      meta_valid_q <= 1'b0;
      meta_q <= '0;
    end else begin
      tail_seen_q <= run_tail_i;
      if (rob_write_i) begin
        rob_valid_q[rob_write_index_i] <= 1'b1;
      end
      if (drain_read) begin
        rob_valid_q[rob_head_q] <= 1'b0;
        rob_head_q <= rob_head_q + 1'b1;
      end

      if (drain_read || drain_event || drain_repeat) begin
        meta_valid_q <= 1'b1;
        meta_q.run <= drain_run;
        meta_q.beat <= drain_beat_q;
        meta_q.has_data <= drain_read || drain_repeat;
        meta_q.run_end <= drain_run_end;
      end else if (beat_pop) begin
        meta_valid_q <= 1'b0;
      end
      run_drain_q <= run_drain_next;
      if (drain_run_end) begin
        drain_beat_q <= '0;
      end else if (drain_read) begin
        drain_beat_q <= drain_beat_q + 1'b1;
      end
    end
  end

  // Merge state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_group_q <= '0;
      acc_bytes_q <= '0;
      finish_q <= 1'b0;
      finish_entry_q <= '0;
      finish_tag_q <= '0;
    end else begin
      acc_valid_q <= acc_next_valid;
      acc_group_q <= acc_next_group;
      acc_bytes_q <= acc_next_bytes;
      finish_q <= finish_next;
      if (!finish_q && finish_next) begin
        finish_entry_q <= merge_entry;
        finish_tag_q   <= merge_tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    acc_data_q <= acc_next_data;
  end

  assign rob_pop_o = drain_read;
  assign run_retire_o = beat_pop && beat_head.meta.run_end;
  assign run_retire_entry_o = merge_entry;
  assign group_write_o = group_head.write;
  assign group_done_o = group_head.done;
  assign group_final_o = group_head.closed;
  assign group_index_o = group_head.group;
  assign group_data_o = group_head.data;
  assign group_bytes_o = group_head.bytes;
  assign group_entry_o = group_head.entry;
  assign group_tag_o = group_head.tag;

  `MVU_ASSERT(BeatWaitsOnRam, meta_valid_q && !beat_pop |=> meta_valid_q && $stable(beat_head),
              clk_i, rst_ni)
  `MVU_ASSERT(GroupQueueCount, group_count <= 2'd2, clk_i, rst_ni)
  `MVU_ASSERT(RobSlotFree, rob_write_i |-> !rob_valid_q[rob_write_index_i], clk_i, rst_ni)
  `MVU_ASSERT(GroupPopValid, group_pop_i |-> group_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(GroupStable, group_valid_o, group_pop_i, group_head, clk_i, rst_ni)
  `MVU_ASSERT(EmitHasRoom, emit |-> group_ready, clk_i, rst_ni)
  `MVU_ASSERT(RepeatAlone, drain_repeat |-> !drain_read && !drain_event && drain_beat_q == '0,
              clk_i, rst_ni)

endmodule
