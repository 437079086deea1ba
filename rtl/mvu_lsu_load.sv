// Load side of the data unit. Runs of up to four loads are split into AXI read
// bursts on free ids, and the beats land in a reorder buffer slot reserved at
// issue. The buffer drains in order, each beat is rotated onto its register
// bytes and merged into whole groups, and a group is written once its
// dst-only permission request on RQ_LDW has come back with the mask bits.
`include "mvu_assert.svh"

module mvu_lsu_load
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 64,
    parameter int unsigned RUN_DEPTH = 8,
    parameter int unsigned MAX_BEATS = 16
) (
    input logic   clk_i,
    // Ready outputs are gated with the reset, so nothing is taken while in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic   kill_i,
    input flush_t flush_i,

    // Runs from the intake
    input  logic     run_valid_i,
    output logic     run_ready_o,
    input  mem_txn_t run_i,

    // Store side, for ordering
    input  logic [     LSU_INSNS-1:0] st_valid_i,
    input  logic [     LSU_INSNS-1:0] st_busy_i,
    input  logic [       PADDR_W-1:0] st_low_i  [     LSU_INSNS],
    input  logic [       PADDR_W-1:0] st_high_i [     LSU_INSNS],
    input  logic [AXI_MAX_WRITES-1:0] wb_valid_i,
    input  logic [       PADDR_W-1:0] wb_low_i  [AXI_MAX_WRITES],
    input  logic [       PADDR_W-1:0] wb_high_i [AXI_MAX_WRITES],
    output logic [     LSU_INSNS-1:0] ld_valid_o,
    output logic [     LSU_INSNS-1:0] ld_busy_o,
    output logic [       PADDR_W-1:0] ld_low_o  [     LSU_INSNS],
    output logic [       PADDR_W-1:0] ld_high_o [     LSU_INSNS],

    // First move and completion
    output logic              move_req_o,
    output logic [SLOT_W-1:0] move_slot_o,
    input  logic              move_grant_i,
    output logic              cpl_req_o,
    output logic [SLOT_W-1:0] cpl_slot_o,
    input  logic              cpl_grant_i,

    // Write permission requests
    output logic    lw_rq_valid_o,
    input  logic    lw_rq_ready_i,
    output op_req_t lw_rq_o,
    input  logic    lw_opnd_valid_i,
    output logic    lw_opnd_ready_o,
    // A permission carries only its tag and mask bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t   lw_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register file writes
    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_req_t wr_o,

    // AXI read channels
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ar_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,

    output logic               err_valid_o,
    output logic [PADDR_W-1:0] err_addr_o,
    output logic               idle_o
);

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned RobIdxW = $clog2(ROB_DEPTH);
  localparam int unsigned RobCountW = RobIdxW + 1;
  localparam int unsigned RunIdxW = $clog2(RUN_DEPTH);
  localparam int unsigned RunPtrW = RunIdxW + 1;
  localparam int unsigned BeatW = 8;
  localparam int unsigned EntryPtrW = LSU_INSN_W + 1;
  localparam int unsigned GroupW = GROUP_IDX_W;
  localparam int unsigned DestW = VRF_BYTE_W + 2;

  typedef logic [RunIdxW-1:0] run_idx_t;
  typedef logic [LSU_INSN_W-1:0] entry_t;

  // Beat leaving the reorder buffer, or the end of a run without beats
  typedef struct packed {
    run_idx_t         run;
    logic [BeatW-1:0] beat;
    logic             has_data;
    logic             run_end;
  } beat_meta_t;

  typedef struct packed {
    beat_meta_t         meta;
    logic [GROUP_W-1:0] data;
  } beat_item_t;

  // Merged group on its way to the register file
  typedef struct packed {
    logic                   write;
    logic                   done;
    logic [GroupW-1:0]      group;
    logic [GROUP_W-1:0]     data;
    logic [GROUP_BYTES-1:0] bytes;
    entry_t                 entry;
    logic [LSU_TAG_W-1:0]   tag;
  } group_item_t;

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

  function automatic logic [ELEM_IDX_W-1:0] group_first_elem(
      input logic [GroupW-1:0] group, input logic [VREG_W-1:0] vreg, input vsew_e eew);
    logic [GroupW-1:0] offset;
    offset = group - {vreg, 1'b0};
    return ELEM_IDX_W'({offset, 5'b0} >> eew);
  endfunction

  // Load instructions, a ring in program order
  logic [LSU_INSNS-1:0] lq_valid_q, lq_dead_q, lq_closed_q, lq_moved_q, lq_has_range_q;
  logic [LSU_INSNS-1:0] lq_masked_q;
  vsew_e lq_eew_q[LSU_INSNS];
  logic [SLOT_W-1:0] lq_slot_q[LSU_INSNS];
  logic [LSU_TAG_W-1:0] lq_tag_q[LSU_INSNS];
  logic [LSU_INSNS-1:0] lq_older_q[LSU_INSNS];
  logic [PADDR_W-1:0] lq_low_q[LSU_INSNS], lq_high_q[LSU_INSNS];
  logic [BeatW-1:0] lq_expected_q[LSU_INSNS], lq_received_q[LSU_INSNS];
  logic [RunPtrW-1:0] lq_runs_q[LSU_INSNS];
  logic [EntryPtrW-1:0] lq_head_q, lq_tail_q;
  logic [LSU_TAG_W-1:0] tag_q;

  // Runs, a ring shared by the issue, permission and drain steps
  mem_txn_t run_q[RUN_DEPTH];
  entry_t run_entry_q[RUN_DEPTH];
  logic [LSU_TAG_W-1:0] run_tag_q[RUN_DEPTH];
  logic [BeatW-1:0] run_issued_q[RUN_DEPTH];
  logic [RUN_DEPTH-1:0] run_ar_done_q;
  logic [RunPtrW-1:0] run_head_q, run_drain_q, run_ar_q, run_perm_q, run_tail_q;

  // Read ids
  logic [NumIds-1:0] id_busy_q;
  logic [RobIdxW-1:0] id_base_q[NumIds];
  logic [BeatW-1:0] id_count_q[NumIds];
  logic [BeatW-1:0] id_len_q[NumIds];
  logic [PADDR_W-1:0] id_addr_q[NumIds];
  entry_t id_entry_q[NumIds];

  // Reorder buffer
  logic [ROB_DEPTH-1:0] rob_valid_q;
  logic [RobIdxW-1:0] rob_head_q, rob_tail_q;
  logic [RobCountW-1:0] rob_used_q;

  logic entry_full;
  entry_t tail_entry, open_entry, head_entry;
  logic [RunPtrW-1:0] run_count;
  logic run_full;

  assign entry_full = (lq_tail_q - lq_head_q) == EntryPtrW'(LSU_INSNS);
  assign tail_entry = lq_tail_q[LSU_INSN_W-1:0];
  assign open_entry = tail_entry - 1'b1;
  assign head_entry = lq_head_q[LSU_INSN_W-1:0];
  assign run_count  = run_tail_q - run_head_q;
  assign run_full   = run_count == RunPtrW'(RUN_DEPTH);

  function automatic logic entry_live(input logic valid, input logic dead,
                                      input logic [SLOT_W-1:0] slot, input flush_t flush);
    return valid && !dead && !(flush.valid && flush.slots[slot]);
  endfunction

  // Intake
  logic   run_push;
  entry_t push_entry;

  assign run_ready_o = rst_ni && !run_full && (!run_i.first || !entry_full);
  assign run_push = run_valid_i && run_ready_o;
  assign push_entry = run_i.first ? tail_entry : open_entry;

  // Read burst issue
  run_idx_t ar_idx;
  // Only some fields of a run are used at each step
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t ar_run;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t   ar_entry;
  logic ar_active, ar_skip, ar_issue;
  logic ar_started_q;
  logic [PADDR_W-1:0] ar_next_q, ar_addr;
  logic [BeatW-1:0] ar_left_q, ar_left, ar_len, to_boundary;
  logic id_free;
  logic [AXI_ID_W-1:0] free_id;
  logic order_ok;
  logic ar_valid_q;
  axi_ar_t ar_q;
  logic [PADDR_W-1:0] ar_run_high;

  assign ar_idx = run_ar_q[RunIdxW-1:0];
  assign ar_run = run_q[ar_idx];
  assign ar_entry = run_entry_q[ar_idx];
  assign ar_active = run_ar_q != run_tail_q;
  assign ar_skip = ar_run.nbytes == '0 || !entry_live(
      lq_valid_q[ar_entry], lq_dead_q[ar_entry], lq_slot_q[ar_entry], flush_i
  );
  assign ar_addr = ar_started_q ? ar_next_q : {ar_run.addr[PADDR_W-1:5], 5'b0};
  assign ar_left = ar_started_q ? ar_left_q : beats_of(ar_run.addr[4:0], ar_run.nbytes);
  assign to_boundary = BeatW'((13'h1000 - 13'(ar_addr[AXI_BOUNDARY_W-1:0])) >> 5);
  assign ar_run_high = ar_run.addr + PADDR_W'(ar_run.nbytes) - 1'b1;

  always_comb begin
    ar_len = ar_left;
    if (ar_len > BeatW'(MAX_BEATS)) begin
      ar_len = BeatW'(MAX_BEATS);
    end
    if (ar_len > to_boundary) begin
      ar_len = to_boundary;
    end
  end

  always_comb begin
    id_free = 1'b0;
    free_id = '0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      if (!id_busy_q[id]) begin
        id_free = 1'b1;
        free_id = AXI_ID_W'(id);
      end
    end
  end

  // A load waits for older overlapping stores to get their write responses.
  // Bursts of a completed store are checked without their age, which is safe
  // because a younger overlapping store cannot write before this load has all
  // its data, and by then the load issues no more reads.
  always_comb begin
    order_ok = 1'b1;
    for (int index = 0; index < LSU_INSNS; index++) begin
      if (lq_older_q[ar_entry][index] && st_busy_i[index] &&
          ar_run.addr <= st_high_i[index] && st_low_i[index] <= ar_run_high) begin
        order_ok = 1'b0;
      end
    end
    for (int index = 0; index < AXI_MAX_WRITES; index++) begin
      if (wb_valid_i[index] && ar_run.addr <= wb_high_i[index] && wb_low_i[index] <= ar_run_high) begin
        order_ok = 1'b0;
      end
    end
  end

  assign ar_issue = ar_active && !ar_skip && id_free && order_ok &&
      RobCountW'(ROB_DEPTH) - rob_used_q >= RobCountW'(ar_len) &&
      (!ar_valid_q || axi_ar_ready_i);

  // Read beats
  logic [RobIdxW-1:0] r_index;
  logic r_beat;

  assign axi_r_ready_o = rst_ni;
  assign r_beat = axi_r_valid_i && axi_r_ready_o;
  assign r_index = id_base_q[axi_r_i.id] + RobIdxW'(id_count_q[axi_r_i.id]);

  // Drain read of the reorder buffer
  run_idx_t drain_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t drain_run;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t   drain_entry;
  logic drain_active, drain_dead, drain_wait;
  logic [BeatW-1:0] drain_beat_q, drain_total;
  logic beat_credit, drain_read, drain_event;
  logic meta_valid_q;
  beat_meta_t meta_q;
  logic [GROUP_W-1:0] rob_data;
  logic [1:0] beat_count;
  logic beat_pop;
  logic beat_valid;
  beat_item_t beat_head;

  assign drain_idx = run_drain_q[RunIdxW-1:0];
  assign drain_run = run_q[drain_idx];
  assign drain_entry = run_entry_q[drain_idx];
  assign drain_active = run_drain_q != run_tail_q;
  assign drain_dead = !entry_live(
      lq_valid_q[drain_entry], lq_dead_q[drain_entry], lq_slot_q[drain_entry], flush_i
  ) || lq_tag_q[drain_entry] != run_tag_q[drain_idx];
  assign drain_wait = drain_dead && !run_ar_done_q[drain_idx];
  assign drain_total = drain_dead ? run_issued_q[drain_idx] : beats_of(
      drain_run.addr[4:0], drain_run.nbytes
  );
  assign beat_credit = 2'(beat_count) + 2'(meta_valid_q) - 2'(beat_pop) <= 2'd1;
  assign drain_event = drain_active && !drain_wait && beat_credit && drain_beat_q == drain_total;
  assign drain_read = drain_active && !drain_wait && beat_credit && drain_total != '0 &&
      drain_beat_q < run_issued_q[drain_idx] && rob_valid_q[rob_head_q];

  mvu_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(GROUP_W)
  ) u_rob (
      .clk_i    (clk_i),
      .rd_en_i  (drain_read),
      .rd_addr_i(rob_head_q),
      .rd_data_o(rob_data),
      .wr_en_i  (r_beat),
      .wr_addr_i(r_index),
      .wr_data_i(axi_r_i.data),
      .wr_mask_i('1)
  );

  // The beat read in the last cycle goes straight to the merge when nothing
  // waits ahead of it, and only queues otherwise
  logic [1:0] beat_fifo_count;
  logic beat_fifo_ready, beat_fifo_valid, beat_bypass;
  beat_item_t beat_fifo_head;

  assign beat_bypass = meta_valid_q && !beat_fifo_valid;

  mvu_fifo #(
      .DEPTH (2),
      .data_t(beat_item_t)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(meta_valid_q && !(beat_bypass && beat_pop)),
      .push_ready_o(beat_fifo_ready),
      .push_data_i ({meta_q, rob_data}),
      .pop_valid_o (beat_fifo_valid),
      .pop_ready_i (beat_pop && beat_fifo_valid),
      .pop_data_o  (beat_fifo_head),
      .count_o     (beat_fifo_count)
  );

  assign beat_valid = beat_fifo_valid || meta_valid_q;
  assign beat_head  = beat_fifo_valid ? beat_fifo_head : {meta_q, rob_data};

  assign beat_count = beat_fifo_count;

  // Realign and merge into groups
  run_idx_t merge_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t merge_run;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic [2*GROUP_W-1:0] data_twice;
  logic [2*GROUP_BYTES-1:0] lanes_twice;

  assign merge_idx = beat_head.meta.run;
  assign merge_run = run_q[merge_idx];
  assign merge_entry = run_entry_q[merge_idx];
  assign merge_tag = run_tag_q[merge_idx];
  assign merge_live = entry_live(
      lq_valid_q[merge_entry], lq_dead_q[merge_entry], lq_slot_q[merge_entry], flush_i
  ) && lq_tag_q[merge_entry] == merge_tag;

  always_comb begin
    rotate = merge_run.vrf_byte[4:0] - merge_run.addr[4:0];
    dest_next = DestW'(merge_run.vrf_byte) + (DestW'(beat_head.meta.beat) << 5) + DestW'(32) -
        DestW'(merge_run.addr[4:0]);
    group_high = GroupW'(dest_next >> 5);
    group_low = group_high - 1'b1;
    run_end_offset = (TXN_BYTES_W + 1)'(merge_run.addr[4:0]) + (TXN_BYTES_W + 1)'(merge_run.nbytes);
    beat_remaining = (TXN_BYTES_W + 2)'(run_end_offset) -
        ((TXN_BYTES_W + 2)'(beat_head.meta.beat) << 5);
    lane_low = (beat_head.meta.beat == '0) ? {1'b0, merge_run.addr[4:0]} : 6'd0;
    lane_high = (beat_remaining >= (TXN_BYTES_W + 2)'(GROUP_BYTES)) ? 6'(GROUP_BYTES) :
        6'(beat_remaining);
    lanes = lane_range(lane_low, lane_high);
    data_twice = {beat_head.data, beat_head.data};
    lanes_twice = {lanes, lanes};
    data_rotated = GROUP_W'(data_twice >> (GROUP_W - 8 * int'(rotate)));
    lanes_rotated = GROUP_BYTES'(lanes_twice >> (GROUP_BYTES - int'(rotate)));
    low_positions = ~((GROUP_BYTES'(1) << rotate) - 1'b1);
    low_bytes = lanes_rotated & low_positions;
    high_bytes = lanes_rotated & ~low_positions;
  end

  // Merge decisions. A beat may close the group held (its lower part lands in
  // a later group) or close the group its lower part completes (its upper
  // part starts the next one); when both happen the beat waits a cycle.
  logic group_ready;
  logic emit;
  group_item_t emit_item;
  logic acc_next_valid;
  logic [GroupW-1:0] acc_next_group;
  logic [GROUP_W-1:0] acc_next_data;
  logic [GROUP_BYTES-1:0] acc_next_bytes;
  logic finish_next;

  always_comb begin
    logic step_valid;
    logic [GroupW-1:0] step_group;
    logic [GROUP_W-1:0] step_data;
    logic [GROUP_BYTES-1:0] step_bytes;
    logic close_held, close_low, closing;

    beat_pop = 1'b0;
    emit = 1'b0;
    emit_item = '0;
    emit_item.entry = merge_entry;
    emit_item.tag = merge_tag;
    acc_next_valid = acc_valid_q;
    acc_next_group = acc_group_q;
    acc_next_data = acc_data_q;
    acc_next_bytes = acc_bytes_q;
    finish_next = finish_q;
    step_valid = acc_valid_q;
    step_group = acc_group_q;
    step_data = acc_data_q;
    step_bytes = acc_bytes_q;
    close_held = beat_head.meta.has_data && |low_bytes && acc_valid_q && acc_group_q != group_low;
    close_low = beat_head.meta.has_data && |high_bytes && (|low_bytes || acc_valid_q) &&
        (|low_bytes ? group_low : acc_group_q) != group_high;
    closing = beat_head.meta.run_end && merge_run.last;

    if (finish_q) begin
      // Second write of a closing beat
      emit_item.entry = finish_entry_q;
      emit_item.tag   = finish_tag_q;
      emit_item.write = acc_valid_q;
      emit_item.done  = 1'b1;
      emit_item.group = acc_group_q;
      emit_item.data  = acc_data_q;
      emit_item.bytes = acc_bytes_q;
      if (group_ready) begin
        emit = 1'b1;
        finish_next = 1'b0;
        acc_next_valid = 1'b0;
      end
    end else if (beat_valid && !merge_live) begin
      beat_pop = 1'b1;
      acc_next_valid = 1'b0;
    end else if (beat_valid && group_ready) begin
      if (close_held && close_low) begin
        emit = 1'b1;
        emit_item.write = 1'b1;
        emit_item.group = acc_group_q;
        emit_item.data = acc_data_q;
        emit_item.bytes = acc_bytes_q;
        acc_next_valid = 1'b0;
      end else begin
        beat_pop = 1'b1;
        if (close_held) begin
          emit = 1'b1;
          emit_item.write = 1'b1;
          emit_item.group = acc_group_q;
          emit_item.data = acc_data_q;
          emit_item.bytes = acc_bytes_q;
          step_valid = 1'b0;
        end
        if (beat_head.meta.has_data && |low_bytes) begin
          step_data = step_valid ? step_data : data_rotated;
          step_bytes = step_valid ? step_bytes : '0;
          step_data = (step_data & ~byte_expand(low_bytes)) |
              (data_rotated & byte_expand(low_bytes));
          step_bytes = step_bytes | low_bytes;
          step_group = group_low;
          step_valid = 1'b1;
        end
        if (close_low) begin
          emit = 1'b1;
          emit_item.write = 1'b1;
          emit_item.group = step_group;
          emit_item.data = step_data;
          emit_item.bytes = step_bytes;
          step_valid = 1'b0;
        end
        if (beat_head.meta.has_data && |high_bytes) begin
          step_data = step_valid ? step_data : data_rotated;
          step_bytes = step_valid ? step_bytes : '0;
          step_data = (step_data & ~byte_expand(high_bytes)) |
              (data_rotated & byte_expand(high_bytes));
          step_bytes = step_bytes | high_bytes;
          step_group = group_high;
          step_valid = 1'b1;
        end
        // A group with every byte in place leaves at once
        if (!emit && step_valid && (closing || step_bytes == '1)) begin
          emit = 1'b1;
          emit_item.write = 1'b1;
          emit_item.done = closing;
          emit_item.group = step_group;
          emit_item.data = step_data;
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
        acc_next_data  = step_data;
        acc_next_bytes = step_bytes;
      end
    end
  end

  logic group_valid;
  logic group_pop;
  logic [1:0] group_count;
  group_item_t group_head;

  mvu_fifo #(
      .DEPTH (2),
      .data_t(group_item_t)
  ) u_group_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(emit),
      .push_ready_o(group_ready),
      .push_data_i (emit_item),
      .pop_valid_o (group_valid),
      .pop_ready_i (group_pop),
      .pop_data_o  (group_head),
      .count_o     (group_count)
  );

  // Permission requests, one per group in write order
  run_idx_t perm_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t perm_run;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t   perm_entry;
  logic perm_active, perm_skip, perm_issue, perm_repeat, perm_run_done;
  logic perm_started_q;
  logic [GroupW-1:0] perm_group_q, perm_group, perm_group_last;
  logic perm_last_valid_q;
  logic [GroupW-1:0] perm_last_group_q;
  logic [LSU_TAG_W-1:0] perm_last_tag_q;
  logic lw_rq_valid_q;
  op_req_t lw_rq_q;
  logic lw_rq_flushed;
  logic [VRF_BYTE_W-1:0] perm_last_byte;
  logic [GroupW-1:0] perm_first_group;

  assign perm_idx = run_perm_q[RunIdxW-1:0];
  assign perm_run = run_q[perm_idx];
  assign perm_entry = run_entry_q[perm_idx];
  assign perm_active = run_perm_q != run_tail_q;
  assign perm_skip = perm_run.nbytes == '0 || !entry_live(
      lq_valid_q[perm_entry], lq_dead_q[perm_entry], lq_slot_q[perm_entry], flush_i
  );
  assign perm_last_byte = perm_run.vrf_byte + VRF_BYTE_W'(perm_run.nbytes) - 1'b1;
  assign perm_first_group = GroupW'(perm_run.vrf_byte >> 5);
  assign perm_group = perm_started_q ? perm_group_q : perm_first_group;
  assign perm_group_last = GroupW'(perm_last_byte >> 5);
  assign perm_repeat = perm_last_valid_q && perm_last_group_q == perm_group &&
      perm_last_tag_q == run_tag_q[perm_idx];
  assign perm_issue = perm_active && !perm_skip && !perm_repeat && (!lw_rq_valid_q || lw_rq_ready_i);
  assign perm_run_done = perm_active && (perm_skip ||
      ((perm_issue || perm_repeat) && perm_group == perm_group_last));

  // Register file writes
  logic write_live, write_stale_opnd, write_go, write_needs_move;
  logic wr_valid_q;
  wr_req_t wr_q;
  entry_t wr_entry_q;
  logic cpl_pend_q;
  entry_t cpl_entry_q;
  entry_t group_entry;

  assign group_entry = group_head.entry;
  assign write_live = entry_live(
      lq_valid_q[group_entry], lq_dead_q[group_entry], lq_slot_q[group_entry], flush_i
  ) && lq_tag_q[group_entry] == group_head.tag;
  assign write_stale_opnd = group_valid && write_live && group_head.write && lw_opnd_valid_i &&
      lw_opnd_i.ctx[CTX_W-1-:LSU_TAG_W] != group_head.tag;
  assign write_needs_move = group_head.write && !lq_moved_q[group_entry];

  always_comb begin
    write_go   = 1'b0;
    move_req_o = 1'b0;
    if (group_valid && write_live && !(group_head.done && cpl_pend_q)) begin
      if (group_head.write) begin
        if (lw_opnd_valid_i && !write_stale_opnd && (!wr_valid_q || wr_ready_i)) begin
          move_req_o = write_needs_move;
          write_go   = !write_needs_move || move_grant_i;
        end
      end else begin
        write_go = 1'b1;
      end
    end
  end

  assign group_pop = group_valid && (!write_live || write_go);
  assign lw_opnd_ready_o = rst_ni && (write_stale_opnd || (write_go && group_head.write));
  assign move_slot_o = lq_slot_q[group_entry];

  // Completion once the last group write is taken. A load that wrote nothing
  // can still be flushed while its completion waits, and then it never completes.
  logic cpl_live;

  assign cpl_live = entry_live(
      lq_valid_q[cpl_entry_q], lq_dead_q[cpl_entry_q], lq_slot_q[cpl_entry_q], flush_i
  );
  assign cpl_req_o = cpl_pend_q && cpl_live &&
      !(wr_valid_q && !wr_ready_i && wr_entry_q == cpl_entry_q);
  assign cpl_slot_o = lq_slot_q[cpl_entry_q];

  logic entry_free_live, entry_free_dead;

  assign entry_free_live = cpl_req_o && cpl_grant_i;
  assign entry_free_dead = lq_valid_q[head_entry] && lq_dead_q[head_entry] &&
      lq_runs_q[head_entry] == '0 && !(cpl_pend_q && cpl_entry_q == head_entry);

  // Load instruction table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_valid_q <= '0;
      lq_dead_q <= '0;
      lq_closed_q <= '0;
      lq_moved_q <= '0;
      lq_has_range_q <= '0;
      lq_masked_q <= '0;
      lq_head_q <= '0;
      lq_tail_q <= '0;
      tag_q <= '0;
      for (int index = 0; index < LSU_INSNS; index++) begin
        lq_slot_q[index] <= '0;
        lq_eew_q[index] <= SEW_8;
        lq_tag_q[index] <= '0;
        lq_older_q[index] <= '0;
        lq_low_q[index] <= '0;
        lq_high_q[index] <= '0;
        lq_expected_q[index] <= '0;
        lq_received_q[index] <= '0;
        lq_runs_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < LSU_INSNS; index++) begin
        lq_older_q[index] <= lq_older_q[index] & st_valid_i;
        if (lq_valid_q[index] && flush_i.valid && flush_i.slots[lq_slot_q[index]]) begin
          lq_dead_q[index] <= 1'b1;
        end
      end

      if (run_push) begin
        if (run_i.first) begin
          lq_valid_q[tail_entry] <= 1'b1;
          lq_dead_q[tail_entry] <= 1'b0;
          lq_moved_q[tail_entry] <= 1'b0;
          lq_has_range_q[tail_entry] <= 1'b0;
          lq_slot_q[tail_entry] <= run_i.slot;
          lq_masked_q[tail_entry] <= run_i.masked;
          lq_eew_q[tail_entry] <= run_i.eew;
          lq_tag_q[tail_entry] <= tag_q;
          lq_older_q[tail_entry] <= st_valid_i;
          lq_expected_q[tail_entry] <= '0;
          lq_received_q[tail_entry] <= '0;
          lq_tail_q <= lq_tail_q + 1'b1;
          tag_q <= tag_q + 1'b1;
        end
        lq_closed_q[push_entry] <= run_i.last;
        lq_expected_q[push_entry] <= (run_i.first ? '0 : lq_expected_q[push_entry]) + beats_of(
            run_i.addr[4:0], run_i.nbytes
        );
        if (run_i.nbytes != '0) begin
          lq_has_range_q[push_entry] <= 1'b1;
          if (run_i.first || !lq_has_range_q[push_entry] || run_i.addr < lq_low_q[push_entry]) begin
            lq_low_q[push_entry] <= run_i.addr;
          end
          if (run_i.first || !lq_has_range_q[push_entry] ||
              run_i.addr + PADDR_W'(run_i.nbytes) - 1'b1 > lq_high_q[push_entry]) begin
            lq_high_q[push_entry] <= run_i.addr + PADDR_W'(run_i.nbytes) - 1'b1;
          end
        end
      end

      for (int index = 0; index < LSU_INSNS; index++) begin
        lq_runs_q[index] <= lq_runs_q[index] +
            RunPtrW'(run_push && push_entry == entry_t'(index)) -
            RunPtrW'(beat_pop && beat_head.meta.run_end && merge_entry == entry_t'(index));
      end

      if (r_beat) begin
        lq_received_q[id_entry_q[axi_r_i.id]] <= lq_received_q[id_entry_q[axi_r_i.id]] + 1'b1;
      end

      if (write_go && group_head.write && write_needs_move) begin
        lq_moved_q[group_entry] <= 1'b1;
      end

      if (entry_free_live || entry_free_dead) begin
        lq_valid_q[head_entry] <= 1'b0;
        lq_head_q <= lq_head_q + 1'b1;
      end
    end
  end

  // Run ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_head_q <= '0;
      run_drain_q <= '0;
      run_ar_q <= '0;
      run_perm_q <= '0;
      run_tail_q <= '0;
      run_ar_done_q <= '0;
    end else begin
      if (run_push) begin
        run_ar_done_q[run_tail_q[RunIdxW-1:0]] <= 1'b0;
        run_tail_q <= run_tail_q + 1'b1;
      end
      if (ar_active && (ar_skip || (ar_issue && ar_len == ar_left))) begin
        run_ar_done_q[ar_idx] <= 1'b1;
        run_ar_q <= run_ar_q + 1'b1;
      end
      if (perm_run_done) begin
        run_perm_q <= run_perm_q + 1'b1;
      end
      if (drain_event || (drain_read && drain_beat_q == drain_total - 1'b1)) begin
        run_drain_q <= run_drain_q + 1'b1;
      end
      if (beat_pop && beat_head.meta.run_end) begin
        run_head_q <= run_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_push) begin
      run_q[run_tail_q[RunIdxW-1:0]] <= run_i;
      run_entry_q[run_tail_q[RunIdxW-1:0]] <= push_entry;
      run_tag_q[run_tail_q[RunIdxW-1:0]] <= run_i.first ? tag_q : lq_tag_q[open_entry];
      run_issued_q[run_tail_q[RunIdxW-1:0]] <= '0;
    end
    if (ar_issue) begin
      run_issued_q[ar_idx] <= run_issued_q[ar_idx] + ar_len;
    end
  end

  // Read issue, ids and reorder buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      ar_started_q <= 1'b0;
      ar_next_q <= '0;
      ar_left_q <= '0;
      id_busy_q <= '0;
      rob_valid_q <= '0;
      rob_head_q <= '0;
      rob_tail_q <= '0;
      rob_used_q <= '0;
      drain_beat_q <= '0;
      meta_valid_q <= 1'b0;
      meta_q <= '0;
    end else begin
      if (ar_issue) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= free_id;
        ar_q.addr <= ar_addr;
        ar_q.len <= AXI_LEN_W'(ar_len - 1'b1);
        ar_q.size <= 3'd5;
        ar_q.burst <= AXI_BURST_INCR;
        ar_started_q <= ar_len != ar_left;
        ar_next_q <= ar_addr + (PADDR_W'(ar_len) << 5);
        ar_left_q <= ar_left - ar_len;
        rob_tail_q <= rob_tail_q + RobIdxW'(ar_len);
      end else begin
        if (axi_ar_ready_i) begin
          ar_valid_q <= 1'b0;
        end
        if (ar_active && ar_skip) begin
          ar_started_q <= 1'b0;
        end
      end

      if (ar_issue) begin
        id_busy_q[free_id] <= 1'b1;
      end
      if (r_beat && axi_r_i.last) begin
        id_busy_q[axi_r_i.id] <= 1'b0;
      end

      if (r_beat) begin
        rob_valid_q[r_index] <= 1'b1;
      end
      if (drain_read) begin
        rob_valid_q[rob_head_q] <= 1'b0;
        rob_head_q <= rob_head_q + 1'b1;
      end
      rob_used_q <= rob_used_q + (ar_issue ? RobCountW'(ar_len) : '0) - RobCountW'(drain_read);

      meta_valid_q <= drain_read || drain_event;
      meta_q.run <= drain_idx;
      meta_q.beat <= drain_beat_q;
      meta_q.has_data <= drain_read;
      meta_q.run_end <= drain_event || drain_beat_q == drain_total - 1'b1;
      if (drain_event || (drain_read && drain_beat_q == drain_total - 1'b1)) begin
        drain_beat_q <= '0;
      end else if (drain_read) begin
        drain_beat_q <= drain_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_issue) begin
      id_base_q[free_id]  <= rob_tail_q;
      id_count_q[free_id] <= '0;
      id_len_q[free_id]   <= ar_len;
      id_addr_q[free_id]  <= ar_addr;
      id_entry_q[free_id] <= ar_entry;
    end
    if (r_beat) begin
      id_count_q[axi_r_i.id] <= id_count_q[axi_r_i.id] + 1'b1;
    end
  end

  // Merge state, permission requests and writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_group_q <= '0;
      acc_bytes_q <= '0;
      finish_q <= 1'b0;
      finish_entry_q <= '0;
      finish_tag_q <= '0;
      perm_started_q <= 1'b0;
      perm_group_q <= '0;
      perm_last_valid_q <= 1'b0;
      perm_last_group_q <= '0;
      perm_last_tag_q <= '0;
      lw_rq_valid_q <= 1'b0;
      lw_rq_q <= '0;
      wr_valid_q <= 1'b0;
      wr_q <= '0;
      wr_entry_q <= '0;
      cpl_pend_q <= 1'b0;
      cpl_entry_q <= '0;
    end else begin
      acc_valid_q <= acc_next_valid;
      acc_group_q <= acc_next_group;
      acc_bytes_q <= acc_next_bytes;
      finish_q <= finish_next;
      if (!finish_q && finish_next) begin
        finish_entry_q <= merge_entry;
        finish_tag_q   <= merge_tag;
      end

      if (perm_issue) begin
        lw_rq_valid_q <= 1'b1;
        lw_rq_q <= '0;
        lw_rq_q.slot <= lq_slot_q[perm_entry];
        lw_rq_q.ctx <= {run_tag_q[perm_idx], (CTX_W - LSU_TAG_W)'(perm_group)};
        lw_rq_q.mask_valid <= perm_run.masked;
        lw_rq_q.mask_base <= group_first_elem(perm_group, perm_run.vreg, perm_run.eew);
        lw_rq_q.mask_last <= perm_run.masked && perm_run.last && perm_group == perm_group_last;
        lw_rq_q.dst_valid <= 1'b1;
        lw_rq_q.dst_group <= perm_group;
        perm_last_valid_q <= 1'b1;
        perm_last_group_q <= perm_group;
        perm_last_tag_q <= run_tag_q[perm_idx];
      end else if (lw_rq_ready_i || lw_rq_flushed) begin
        // A request of a flushed slot is withdrawn, as the sequencer drops that slot
        lw_rq_valid_q <= 1'b0;
      end
      if (perm_run_done) begin
        perm_started_q <= 1'b0;
      end else if (perm_issue || (perm_active && perm_repeat)) begin
        perm_started_q <= 1'b1;
        perm_group_q   <= perm_group + 1'b1;
      end

      if (write_go && group_head.write) begin
        wr_valid_q <= 1'b1;
        wr_q.slot <= lq_slot_q[group_entry];
        wr_q.group <= group_head.group;
        wr_q.kind <= WR_FULL;
        wr_q.half <= 1'b0;
        wr_q.bit_offset <= '0;
        wr_q.data <= group_head.data;
        wr_q.be <= group_head.bytes & (lq_masked_q[group_entry] ? mask_bytes(
            lw_opnd_i.mask, lq_eew_q[group_entry]
        ) : '1);
        wr_q.last <= 1'b1;
        wr_entry_q <= group_entry;
      end else if (wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end

      if (write_go && group_head.done) begin
        cpl_pend_q  <= 1'b1;
        cpl_entry_q <= group_entry;
      end else if (entry_free_live || (cpl_pend_q && !cpl_live)) begin
        cpl_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    acc_data_q <= acc_next_data;
  end

  assign lw_rq_flushed = flush_i.valid && flush_i.slots[lw_rq_q.slot];
  assign lw_rq_valid_o = lw_rq_valid_q;
  assign lw_rq_o = lw_rq_q;
  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;
  assign axi_ar_valid_o = ar_valid_q;
  assign axi_ar_o = ar_q;

  // Bus errors on read data
  assign err_valid_o = r_beat && axi_r_i.resp[1];
  assign err_addr_o = id_addr_q[axi_r_i.id];

  // Ordering view for the store side
  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      ld_valid_o[index] = lq_valid_q[index];
      ld_busy_o[index] = lq_valid_q[index] && !lq_dead_q[index] && lq_has_range_q[index] &&
          !(lq_closed_q[index] && lq_received_q[index] == lq_expected_q[index]);
      ld_low_o[index] = lq_low_q[index];
      ld_high_o[index] = lq_high_q[index];
    end
  end

  assign idle_o = lq_valid_q == '0 && id_busy_q == '0 && !ar_valid_q && run_count == '0 &&
      !wr_valid_q && !cpl_pend_q && !lw_rq_valid_q;

  `MVU_ASSERT_STABLE(ArStable, axi_ar_valid_o, axi_ar_ready_i, axi_ar_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(LwReqStable,
              lw_rq_valid_o && !lw_rq_ready_i && !lw_rq_flushed |=> lw_rq_valid_o && $stable
              (lw_rq_o), clk_i, rst_ni)
  `MVU_ASSERT(ReadIdBusy, axi_r_valid_i |-> id_busy_q[axi_r_i.id], clk_i, rst_ni)
  `MVU_ASSERT(ReadLastMatchesLen,
              r_beat |-> axi_r_i.last == (id_count_q[axi_r_i.id] + 1'b1 == id_len_q[axi_r_i.id]),
              clk_i, rst_ni)
  `MVU_ASSERT(BeatQueueRoom, meta_valid_q |-> beat_fifo_ready, clk_i, rst_ni)
  `MVU_ASSERT(GroupQueueCount, group_count <= 2'd2, clk_i, rst_ni)
  `MVU_ASSERT(RobNoOverflow, rob_used_q <= RobCountW'(ROB_DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(RobSlotFree, r_beat |-> !rob_valid_q[r_index], clk_i, rst_ni)
  `MVU_ASSERT(OpenRunHasEntry,
              run_push && !run_i.first |-> lq_valid_q[open_entry] && !lq_closed_q[open_entry],
              clk_i, rst_ni)
  `MVU_ASSERT(PermissionMatchesGroup,
              write_go && group_head.write |-> lw_opnd_i.ctx[GroupW-1:0] == group_head.group,
              clk_i, rst_ni)
  logic [LSU_INSNS-1:0] flushed_entries;

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      flushed_entries[index] = flush_i.valid && flush_i.slots[lq_slot_q[index]];
    end
  end

  `MVU_ASSERT(FlushedNeverMoved, (lq_valid_q & lq_moved_q & flushed_entries) == '0, clk_i, rst_ni)
  `MVU_ASSERT(CplIsOldest, entry_free_live |-> cpl_entry_q == head_entry, clk_i, rst_ni)
  `MVU_ASSERT(NoMoveInKill, move_grant_i |-> !kill_i, clk_i, rst_ni)

endmodule
