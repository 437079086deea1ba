// Store side of the data unit. Each run of up to four stores waits in a short
// issue ring until it has asked RQ_STD for its source groups and its write
// bursts on id 0 are decided, in program order once no older overlapping load
// still waits for data. mvu_lsu_store_beat builds the beats of decided bursts
// only, so a flushed store never leaves data in the write queue. A store
// completes once its last beat is on the bus. The loads see its runs until they
// are cut into bursts, and every burst by page and lines until its response.
`include "mvu_assert.svh"

module mvu_lsu_store
  import mvu_pkg::*;
#(
    parameter int unsigned RUN_DEPTH = 16,
    parameter int unsigned ISSUE_DEPTH = 4,
    parameter int unsigned MAX_BEATS = 16,
    localparam int unsigned PageW = PADDR_W - AXI_BOUNDARY_W,
    localparam int unsigned LineOffW = AXI_BOUNDARY_W - 5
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

    // Load side, for ordering
    input  logic [LSU_INSNS-1:0] ld_valid_i,
    input  logic [LSU_INSNS-1:0] ld_busy_i,
    input  logic [  PADDR_W-1:0] ld_low_i  [LSU_INSNS],
    input  logic [  PADDR_W-1:0] ld_high_i [LSU_INSNS],
    output logic [LSU_INSNS-1:0] st_valid_o,

    // Runs not yet cut into bursts, by page and lines
    output logic [ISSUE_DEPTH-1:0] pend_valid_o,
    output logic [ISSUE_DEPTH-1:0] pend_cross_o,
    output logic [ LSU_INSN_W-1:0] pend_entry_o[ISSUE_DEPTH],
    output logic [      PageW-1:0] pend_page_o [ISSUE_DEPTH],
    output logic [   LineOffW-1:0] pend_first_o[ISSUE_DEPTH],
    output logic [   LineOffW-1:0] pend_last_o [ISSUE_DEPTH],

    // Bursts awaiting responses, and whether their store has completed
    output logic [AXI_MAX_WRITES-1:0] burst_valid_o,
    output logic [AXI_MAX_WRITES-1:0] burst_done_o,
    output logic [    LSU_INSN_W-1:0] burst_entry_o[AXI_MAX_WRITES],
    output logic [         PageW-1:0] burst_page_o [AXI_MAX_WRITES],
    output logic [      LineOffW-1:0] burst_first_o[AXI_MAX_WRITES],
    output logic [      LineOffW-1:0] burst_last_o [AXI_MAX_WRITES],

    // First move and completion
    output logic              move_req_o,
    output logic [SLOT_W-1:0] move_slot_o,
    input  logic              move_grant_i,
    output logic              cpl_req_o,
    output logic [SLOT_W-1:0] cpl_slot_o,
    input  logic              cpl_grant_i,

    // Store data reads
    output logic    sd_rq_valid_o,
    input  logic    sd_rq_ready_i,
    output op_req_t sd_rq_o,
    input  logic    sd_opnd_valid_i,
    output logic    sd_opnd_ready_o,
    // Store data comes on operand a only
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t   sd_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI write channels
    output logic    axi_aw_valid_o,
    input  logic    axi_aw_ready_i,
    output axi_aw_t axi_aw_o,
    output logic    axi_w_valid_o,
    input  logic    axi_w_ready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_b_valid_i,
    output logic    axi_b_ready_o,
    input  axi_b_t  axi_b_i,

    output logic               err_valid_o,
    output logic [PADDR_W-1:0] err_addr_o,
    output logic               idle_o
);

  localparam int unsigned RunIdxW = $clog2(RUN_DEPTH);
  localparam int unsigned RunPtrW = RunIdxW + 1;
  localparam int unsigned IssueIdxW = $clog2(ISSUE_DEPTH);
  localparam int unsigned IssuePtrW = IssueIdxW + 1;
  localparam int unsigned BeatW = 8;
  localparam int unsigned EntryPtrW = LSU_INSN_W + 1;
  localparam int unsigned GroupW = GROUP_IDX_W;
  localparam int unsigned WriteCountW = $clog2(AXI_MAX_WRITES + 1);
  localparam int unsigned BurstIdxW = $clog2(AXI_MAX_WRITES);

  typedef logic [IssueIdxW-1:0] issue_idx_t;
  typedef logic [LSU_INSN_W-1:0] entry_t;

  function automatic logic [BeatW-1:0] beats_of(input logic [4:0] offset,
                                                input logic [TXN_BYTES_W-1:0] nbytes);
    logic [TXN_BYTES_W+1:0] span;
    span = (TXN_BYTES_W + 2)'(offset) + (TXN_BYTES_W + 2)'(nbytes) + 'd31;
    return (nbytes == '0) ? '0 : BeatW'(span >> 5);
  endfunction

  function automatic logic [ELEM_IDX_W-1:0] group_first_elem(
      input logic [GroupW-1:0] group, input logic [VREG_W-1:0] vreg, input vsew_e eew);
    logic [GroupW-1:0] offset;
    offset = group - {vreg, 1'b0};
    return ELEM_IDX_W'({offset, 5'b0} >> eew);
  endfunction

  function automatic logic entry_live(input logic valid, input logic dead,
                                      input logic [SLOT_W-1:0] slot, input flush_t flush);
    return valid && !dead && !(flush.valid && flush.slots[slot]);
  endfunction

  // Store table, program order
  logic [LSU_INSNS-1:0] sq_valid_q, sq_dead_q, sq_closed_q, sq_issued_q, sq_moved_q;
  logic [SLOT_W-1:0] sq_slot_q[LSU_INSNS];
  logic [LSU_TAG_W-1:0] sq_tag_q[LSU_INSNS];
  logic [LSU_INSNS-1:0] sq_older_q[LSU_INSNS];
  logic [RunPtrW-1:0] sq_runs_q[LSU_INSNS];
  logic [EntryPtrW-1:0] sq_head_q, sq_tail_q;
  logic [LSU_TAG_W-1:0] tag_q;

  // Issue ring
  mem_txn_t issue_q[ISSUE_DEPTH];
  entry_t issue_entry_q[ISSUE_DEPTH];
  logic [LSU_TAG_W-1:0] issue_tag_q[ISSUE_DEPTH];
  logic [IssuePtrW-1:0] issue_head_q, run_read_q, run_aw_q, issue_tail_q;

  logic entry_full;
  entry_t tail_entry, open_entry, head_entry;
  logic [RunPtrW-1:0] run_count;
  logic run_full, issue_full, issue_free;
  logic [LSU_TAG_W-1:0] push_tag;

  assign entry_full = (sq_tail_q - sq_head_q) == EntryPtrW'(LSU_INSNS);
  assign tail_entry = sq_tail_q[LSU_INSN_W-1:0];
  assign open_entry = tail_entry - 1'b1;
  assign head_entry = sq_head_q[LSU_INSN_W-1:0];
  assign run_full   = run_count == RunPtrW'(RUN_DEPTH);
  assign issue_full = (issue_tail_q - issue_head_q) == IssuePtrW'(ISSUE_DEPTH);
  assign issue_free = issue_head_q != run_read_q && issue_head_q != run_aw_q;

  // Intake
  logic   run_push;
  entry_t push_entry;

  assign run_ready_o = rst_ni && !run_full && !issue_full && (!run_i.first || !entry_full);
  assign run_push = run_valid_i && run_ready_o;
  assign push_entry = run_i.first ? tail_entry : open_entry;
  assign push_tag = run_i.first ? tag_q : sq_tag_q[open_entry];

  // Source group reads
  issue_idx_t read_idx;
  // Only some fields of a run are used at each step
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t read_run;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t read_entry;
  logic read_active, read_skip, read_issue, read_run_done;
  logic read_started_q;
  logic [GroupW-1:0] read_group_q, read_group, read_group_last;
  logic [VRF_BYTE_W-1:0] read_last_byte;
  logic [4:0] read_end_offset;
  logic sd_rq_valid_q;
  op_req_t sd_rq_q;
  logic sd_rq_flushed;

  // A segment run reads every field of each group it touches, in the order
  // mvu_lsu_store_beat takes them. Its first group was already read when the
  // previous run of the store ended in it.
  logic read_seen_q, read_covered, read_group_end;
  logic [LSU_TAG_W-1:0] read_seen_tag_q;
  logic [2:0] read_seen_group_q, read_field_q;
  logic [GroupW-1:0] read_ask;
  logic read_mask_holds;

  assign read_idx = run_read_q[IssueIdxW-1:0];
  assign read_run = issue_q[read_idx];
  assign read_entry = issue_entry_q[read_idx];
  assign read_active = run_read_q != issue_tail_q;
  assign read_covered = read_seen_q && read_seen_tag_q == issue_tag_q[read_idx] &&
      read_seen_group_q == read_run.seg_first[7:5];
  assign read_skip = read_run.nbytes == '0 || !entry_live(
      sq_valid_q[read_entry], sq_dead_q[read_entry], sq_slot_q[read_entry], flush_i
  ) || (read_run.seg && read_covered && read_run.seg_first[7:5] == read_run.seg_last[7:5]);
  assign read_last_byte = read_run.vrf_byte + VRF_BYTE_W'(read_run.nbytes) - 1'b1;
  assign read_end_offset = read_run.vrf_byte[4:0] + read_run.nbytes[4:0];

  always_comb begin
    read_group = read_started_q ? read_group_q : GroupW'(read_run.vrf_byte >> 5);
    read_group_last = GroupW'(read_last_byte >> 5);
    if (read_run.seg) begin
      read_group = read_started_q ? read_group_q : {read_run.vreg, 1'b0} +
          GroupW'(read_run.seg_first[7:5]) + GroupW'(read_covered);
      read_group_last = {read_run.vreg, 1'b0} + GroupW'(read_run.seg_last[7:5]);
    end
  end

  assign read_ask = read_group + (GroupW'(read_field_q) << (read_run.seg_step + 1'b1));
  assign read_mask_holds = mask_holds(
      read_run.masked, group_first_elem(read_group, read_run.vreg, read_run.eew), read_ask
  );
  assign read_group_end = !read_run.seg || read_field_q == read_run.seg_nf;
  assign read_issue = read_active && !read_skip && (!sd_rq_valid_q || sd_rq_ready_i);
  assign read_run_done = read_active && (read_skip ||
      (read_issue && read_group == read_group_last && read_group_end));

  // Burst decisions
  issue_idx_t aw_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t aw_run;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t aw_entry;
  logic aw_active, aw_skip, aw_room, aw_ready, aw_issue, aw_run_done;
  logic aw_started_q;
  logic [PADDR_W-1:0] aw_next_q, aw_addr, aw_run_high;
  logic [BeatW-1:0] aw_left_q, aw_left, aw_len, to_boundary;
  logic order_ok;
  logic [WriteCountW-1:0] writes_out_q;
  logic aw_valid_q;
  axi_aw_t aw_q;
  logic aw_needs_move;
  logic b_take;

  assign aw_idx = run_aw_q[IssueIdxW-1:0];
  assign aw_run = issue_q[aw_idx];
  assign aw_entry = issue_entry_q[aw_idx];
  assign aw_active = run_aw_q != issue_tail_q;
  assign aw_skip = aw_run.nbytes == '0 || !entry_live(
      sq_valid_q[aw_entry], sq_dead_q[aw_entry], sq_slot_q[aw_entry], flush_i
  );
  assign aw_addr = aw_started_q ? aw_next_q : {aw_run.addr[PADDR_W-1:5], 5'b0};
  assign aw_left = aw_started_q ? aw_left_q : beats_of(aw_run.addr[4:0], aw_run.nbytes);
  assign to_boundary = BeatW'((13'h1000 - 13'(aw_addr[AXI_BOUNDARY_W-1:0])) >> 5);
  assign aw_run_high = aw_run.addr + PADDR_W'(aw_run.nbytes) - 1'b1;

  always_comb begin
    aw_len = aw_left;
    if (aw_len > BeatW'(MAX_BEATS)) begin
      aw_len = BeatW'(MAX_BEATS);
    end
    if (aw_len > to_boundary) begin
      aw_len = to_boundary;
    end
  end

  // Wait for older overlapping loads
  always_comb begin
    order_ok = 1'b1;
    for (int index = 0; index < LSU_INSNS; index++) begin
      if (sq_older_q[aw_entry][index] && ld_busy_i[index] &&
          aw_run.addr <= ld_high_i[index] && ld_low_i[index] <= aw_run_high) begin
        order_ok = 1'b0;
      end
    end
  end

  // A response taken in this cycle frees its place for the next burst at once,
  // but only for bursts that need no first move, to keep the response channel
  // off the move request.
  assign aw_needs_move = !sq_moved_q[aw_entry];
  assign aw_room = writes_out_q < WriteCountW'(AXI_MAX_WRITES) || (b_take && !aw_needs_move);
  assign aw_ready = aw_active && !aw_skip && order_ok && aw_room && (!aw_valid_q || axi_aw_ready_i);
  assign move_req_o = aw_ready && aw_needs_move;
  assign move_slot_o = sq_slot_q[aw_entry];
  assign aw_issue = aw_ready && (!aw_needs_move || move_grant_i);
  assign aw_run_done = aw_active && (aw_skip || (aw_issue && aw_len == aw_left));

  // Beat assembly
  logic [LSU_INSNS-1:0] live_entries, beats_sent;
  logic   run_done;
  entry_t run_done_entry;
  logic   beat_idle;

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      live_entries[index] =
          entry_live(sq_valid_q[index], sq_dead_q[index], sq_slot_q[index], flush_i);
    end
  end

  mvu_lsu_store_beat #(
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .MAX_BEATS  (MAX_BEATS)
  ) u_beat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_push_i      (run_push),
      .run_i           (run_i),
      .push_entry_i    (push_entry),
      .push_tag_i      (push_tag),
      .run_count_o     (run_count),
      .issue_free_i    (issue_free),
      .aw_decided_i    (run_aw_q - issue_head_q),
      .aw_partial_i    (aw_active && aw_started_q),
      .aw_issue_i      (aw_issue),
      .aw_len_i        (aw_len),
      .aw_sent_i       (axi_aw_valid_o && axi_aw_ready_i),
      .aw_sent_len_i   (axi_aw_o.len),
      .entry_live_i    (live_entries),
      .entry_tag_i     (sq_tag_q),
      .run_done_o      (run_done),
      .run_done_entry_o(run_done_entry),
      .beats_sent_o    (beats_sent),
      .sd_opnd_valid_i (sd_opnd_valid_i),
      .sd_opnd_ready_o (sd_opnd_ready_o),
      .sd_opnd_i       (sd_opnd_i),
      .axi_w_valid_o   (axi_w_valid_o),
      .axi_w_ready_i   (axi_w_ready_i),
      .axi_w_o         (axi_w_o),
      .idle_o          (beat_idle)
  );

  // Response ring, issue order
  logic head_done, head_beats_sent, entry_free_live, entry_free_dead;
  logic [AXI_MAX_WRITES-1:0] wb_valid_q;
  logic [BurstIdxW:0] wb_head_q, wb_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_head_q  <= '0;
      wb_tail_q  <= '0;
    end else begin
      if (b_take) begin
        wb_valid_q[wb_head_q[BurstIdxW-1:0]] <= 1'b0;
        wb_head_q <= wb_head_q + 1'b1;
      end
      if (aw_issue) begin
        wb_valid_q[wb_tail_q[BurstIdxW-1:0]] <= 1'b1;
        wb_tail_q <= wb_tail_q + 1'b1;
      end
    end
  end

  // Burst lines for the error address. The RAM is read a cycle ahead at the
  // next response head, and a line written in that cycle to the address being
  // read comes from its own register because the RAM returns the old word then.
  logic [BurstIdxW-1:0] line_read_addr;
  logic [PADDR_W-6:0] line_read_data, line_written_q, head_line;
  logic line_bypass_q;

  assign line_read_addr = wb_head_q[BurstIdxW-1:0] + BurstIdxW'(b_take);

  mvu_ram_1r1w #(
      .DEPTH(AXI_MAX_WRITES),
      .WIDTH(PADDR_W - 5)
  ) u_lines (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(line_read_addr),
      .rd_data_o(line_read_data),
      .wr_en_i  (aw_issue),
      .wr_addr_i(wb_tail_q[BurstIdxW-1:0]),
      .wr_data_i(aw_addr[PADDR_W-1:5]),
      .wr_mask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_bypass_q  <= 1'b0;
      line_written_q <= '0;
    end else begin
      line_bypass_q <= aw_issue && wb_tail_q[BurstIdxW-1:0] == line_read_addr;
      if (aw_issue) begin
        line_written_q <= aw_addr[PADDR_W-1:5];
      end
    end
  end

  assign head_line = line_bypass_q ? line_written_q : line_read_data;

  // Burst records for the load ordering check. Every burst stays inside one
  // 4 KiB page, so its page and line range say exactly which lines it writes.
  // A burst is done once its store has completed, and the loads then wait on
  // it whatever their age. Waiting on a completed store never deadlocks
  // because it needs nothing more to finish.
  logic [AXI_MAX_WRITES-1:0] burst_done_q;
  entry_t burst_entry_q[AXI_MAX_WRITES];
  logic [PageW-1:0] burst_page_q[AXI_MAX_WRITES];
  logic [LineOffW-1:0] burst_first_q[AXI_MAX_WRITES], burst_last_q[AXI_MAX_WRITES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_done_q <= '0;
    end else begin
      for (int index = 0; index < AXI_MAX_WRITES; index++) begin
        if (entry_free_live && burst_entry_q[index] == head_entry) begin
          burst_done_q[index] <= 1'b1;
        end
      end
      if (aw_issue) begin
        burst_done_q[wb_tail_q[BurstIdxW-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_issue) begin
      burst_entry_q[wb_tail_q[BurstIdxW-1:0]] <= aw_entry;
      burst_page_q[wb_tail_q[BurstIdxW-1:0]] <= aw_addr[PADDR_W-1:AXI_BOUNDARY_W];
      burst_first_q[wb_tail_q[BurstIdxW-1:0]] <= aw_addr[AXI_BOUNDARY_W-1:5];
      burst_last_q[wb_tail_q[BurstIdxW-1:0]] <=
          aw_addr[AXI_BOUNDARY_W-1:5] + LineOffW'(aw_len - 1'b1);
    end
  end

  assign burst_valid_o = wb_valid_q;
  assign burst_done_o  = burst_done_q;
  assign burst_entry_o = burst_entry_q;
  assign burst_page_o  = burst_page_q;
  assign burst_first_o = burst_first_q;
  assign burst_last_o  = burst_last_q;

  // Runs still to be cut into bursts. The run being cut shows only its rest.
  // A run of a huge page may go on into the next 4 KiB page (cross), where
  // it covers the lines up to its last.
  logic [IssuePtrW-1:0] pend_count;

  assign pend_count = issue_tail_q - run_aw_q;

  always_comb begin
    for (int index = 0; index < ISSUE_DEPTH; index++) begin
      issue_idx_t place;
      logic [PADDR_W-1:0] start;
      logic [AXI_BOUNDARY_W:0] run_end;
      place = issue_idx_t'(index) - aw_idx;
      start = issue_q[index].addr;
      if (issue_idx_t'(index) == aw_idx && aw_started_q) begin
        start = aw_next_q;
      end
      run_end = (AXI_BOUNDARY_W + 1)'(issue_q[index].addr[AXI_BOUNDARY_W-1:0]) +
          (AXI_BOUNDARY_W + 1)'(issue_q[index].nbytes) - 1'b1;
      pend_valid_o[index] = IssuePtrW'(place) < pend_count && issue_q[index].nbytes != '0 &&
          !sq_dead_q[issue_entry_q[index]];
      pend_cross_o[index] = run_end[AXI_BOUNDARY_W] &&
          start[AXI_BOUNDARY_W] == issue_q[index].addr[AXI_BOUNDARY_W];
      pend_entry_o[index] = issue_entry_q[index];
      pend_page_o[index] = start[PADDR_W-1:AXI_BOUNDARY_W];
      pend_first_o[index] = start[AXI_BOUNDARY_W-1:5];
      pend_last_o[index] = run_end[AXI_BOUNDARY_W-1:5];
    end
  end

  // In-order responses on id 0
  assign axi_b_ready_o = rst_ni;
  assign b_take = axi_b_valid_i && axi_b_ready_o;
  assign err_valid_o = b_take && axi_b_i.resp[1];
  assign err_addr_o = {head_line, 5'b0};

  // Completion, oldest first

  assign head_beats_sent = beats_sent[head_entry];
  assign head_done = entry_live(
      sq_valid_q[head_entry], sq_dead_q[head_entry], sq_slot_q[head_entry], flush_i
  ) && sq_issued_q[head_entry] && sq_runs_q[head_entry] == '0 && head_beats_sent &&
      !(sd_rq_valid_q && sd_rq_q.slot == sq_slot_q[head_entry]);
  assign cpl_req_o = head_done;
  assign cpl_slot_o = sq_slot_q[head_entry];
  assign entry_free_live = head_done && cpl_grant_i;
  assign entry_free_dead = sq_valid_q[head_entry] && sq_dead_q[head_entry] &&
      sq_runs_q[head_entry] == '0;

  // Store instruction table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= '0;
      sq_dead_q <= '0;
      sq_closed_q <= '0;
      sq_issued_q <= '0;
      sq_moved_q <= '0;
      sq_head_q <= '0;
      sq_tail_q <= '0;
      tag_q <= '0;
      for (int index = 0; index < LSU_INSNS; index++) begin
        sq_slot_q[index]  <= '0;
        sq_tag_q[index]   <= '0;
        sq_older_q[index] <= '0;
        sq_runs_q[index]  <= '0;
      end
    end else begin
      for (int index = 0; index < LSU_INSNS; index++) begin
        sq_older_q[index] <= sq_older_q[index] & ld_valid_i;
        if (sq_valid_q[index] && flush_i.valid && flush_i.slots[sq_slot_q[index]]) begin
          sq_dead_q[index] <= 1'b1;
        end
        sq_runs_q[index] <= sq_runs_q[index] +
            RunPtrW'(run_push && push_entry == entry_t'(index)) -
            RunPtrW'(run_done && run_done_entry == entry_t'(index));
      end

      if (run_push) begin
        if (run_i.first) begin
          sq_valid_q[tail_entry] <= 1'b1;
          sq_dead_q[tail_entry] <= 1'b0;
          sq_issued_q[tail_entry] <= 1'b0;
          sq_moved_q[tail_entry] <= 1'b0;
          sq_slot_q[tail_entry] <= run_i.slot;
          sq_tag_q[tail_entry] <= tag_q;
          sq_older_q[tail_entry] <= ld_valid_i;
          sq_tail_q <= sq_tail_q + 1'b1;
          tag_q <= tag_q + 1'b1;
        end
        sq_closed_q[push_entry] <= run_i.last;
      end

      if (aw_issue && aw_needs_move) begin
        sq_moved_q[aw_entry] <= 1'b1;
      end
      if (aw_run_done && aw_run.last) begin
        sq_issued_q[aw_entry] <= 1'b1;
      end

      if (entry_free_live || entry_free_dead) begin
        sq_valid_q[head_entry] <= 1'b0;
        sq_head_q <= sq_head_q + 1'b1;
      end
    end
  end

  // Issue ring and run ring positions. Issue entries and tags are reset flops,
  // not a memory, because Yosys merges a memory read that feeds the reset
  // sd_rq_q into a read port and then leaves the tag bits of sd_rq_o undriven.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_head_q <= '0;
      run_read_q <= '0;
      run_aw_q <= '0;
      issue_tail_q <= '0;
      for (int index = 0; index < ISSUE_DEPTH; index++) begin
        issue_entry_q[index] <= '0;
        issue_tag_q[index]   <= '0;
      end
    end else begin
      if (run_push) begin
        issue_tail_q <= issue_tail_q + 1'b1;
        issue_entry_q[issue_tail_q[IssueIdxW-1:0]] <= push_entry;
        issue_tag_q[issue_tail_q[IssueIdxW-1:0]] <= push_tag;
      end
      if (read_run_done) begin
        run_read_q <= run_read_q + 1'b1;
      end
      if (aw_run_done) begin
        run_aw_q <= run_aw_q + 1'b1;
      end
      if (issue_free) begin
        issue_head_q <= issue_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_push) begin
      issue_q[issue_tail_q[IssueIdxW-1:0]] <= run_i;
    end
  end

  // Reads, bursts and beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_started_q <= 1'b0;
      read_group_q <= '0;
      read_field_q <= '0;
      read_seen_q <= 1'b0;
      read_seen_tag_q <= '0;
      read_seen_group_q <= '0;
      sd_rq_valid_q <= 1'b0;
      sd_rq_q <= '0;
      aw_started_q <= 1'b0;
      aw_next_q <= '0;
      aw_left_q <= '0;
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      writes_out_q <= '0;
    end else begin
      // A request of a flushed slot is withdrawn because the sequencer drops
      // that slot.
      if (read_issue) begin
        sd_rq_valid_q <= 1'b1;
        sd_rq_q <= '0;
        sd_rq_q.slot <= sq_slot_q[read_entry];
        sd_rq_q.ctx <= {issue_tag_q[read_idx], (CTX_W - LSU_TAG_W)'(read_ask)};
        sd_rq_q.a.valid <= 1'b1;
        sd_rq_q.a.read <= 1'b1;
        sd_rq_q.a.group <= read_ask;
        // The last group of a run is read again when the next run starts inside
        // it.
        sd_rq_q.a.last <= (read_group != read_group_last || read_run.last || read_end_offset == '0 ||
            read_run.seg) && !read_mask_holds;
        sd_rq_q.a.eew <= read_run.eew;
        sd_rq_q.mask_valid <= read_run.masked;
        sd_rq_q.mask_base <= group_first_elem(read_group, read_run.vreg, read_run.eew);
        sd_rq_q.mask_last <= read_run.masked && read_run.last && read_group == read_group_last &&
            read_group_end;
      end else if (sd_rq_ready_i || sd_rq_flushed) begin
        sd_rq_valid_q <= 1'b0;
      end
      if (read_run_done) begin
        read_started_q <= 1'b0;
        read_field_q   <= '0;
      end else if (read_issue && !read_group_end) begin
        read_started_q <= 1'b1;
        read_group_q   <= read_group;
        read_field_q   <= read_field_q + 1'b1;
      end else if (read_issue) begin
        read_started_q <= 1'b1;
        read_group_q   <= read_group + 1'b1;
        read_field_q   <= '0;
      end
      if (read_run_done && read_run.seg && read_run.nbytes != '0 && !read_skip) begin
        read_seen_q <= 1'b1;
        read_seen_tag_q <= issue_tag_q[read_idx];
        read_seen_group_q <= read_run.seg_last[7:5];
      end

      if (aw_issue) begin
        aw_valid_q <= 1'b1;
        aw_q.id <= '0;
        aw_q.addr <= aw_addr;
        aw_q.len <= AXI_LEN_W'(aw_len - 1'b1);
        aw_q.size <= 3'd5;
        aw_q.burst <= AXI_BURST_INCR;
        aw_started_q <= aw_len != aw_left;
        aw_next_q <= aw_addr + (PADDR_W'(aw_len) << 5);
        aw_left_q <= aw_left - aw_len;
      end else begin
        if (axi_aw_ready_i) begin
          aw_valid_q <= 1'b0;
        end
        if (aw_active && aw_skip) begin
          aw_started_q <= 1'b0;
        end
      end
      writes_out_q <= writes_out_q + WriteCountW'(aw_issue) - WriteCountW'(b_take);
    end
  end

  assign sd_rq_flushed = flush_i.valid && flush_i.slots[sd_rq_q.slot];
  assign sd_rq_valid_o = sd_rq_valid_q;
  assign sd_rq_o = sd_rq_q;
  assign axi_aw_valid_o = aw_valid_q;
  assign axi_aw_o = aw_q;

  assign st_valid_o = sq_valid_q;

  assign idle_o = sq_valid_q == '0 && writes_out_q == '0 && !aw_valid_q && beat_idle &&
      issue_tail_q == issue_head_q && !sd_rq_valid_q;

  logic [LSU_INSNS-1:0] flushed_entries;
  logic [AXI_MAX_WRITES-1:0] burst_owner_valid;

  always_comb begin
    for (int index = 0; index < AXI_MAX_WRITES; index++) begin
      burst_owner_valid[index] = sq_valid_q[burst_entry_q[index]];
    end
  end

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      flushed_entries[index] = flush_i.valid && flush_i.slots[sq_slot_q[index]];
    end
  end

  `MVU_ASSERT_STABLE(AwStable, axi_aw_valid_o, axi_aw_ready_i, axi_aw_o, clk_i, rst_ni)
  `MVU_ASSERT(SdReqStable,
              sd_rq_valid_o && !sd_rq_ready_i && !sd_rq_flushed |=> sd_rq_valid_o && $stable
              (sd_rq_o), clk_i, rst_ni)
  `MVU_ASSERT(BurstsTracked, $countones(wb_valid_q) == int'(writes_out_q), clk_i, rst_ni)
  `MVU_ASSERT(
      BurstRoom,
      aw_issue |-> !wb_valid_q[wb_tail_q[BurstIdxW-1:0]] || (b_take && wb_head_q[BurstIdxW-1:0] == wb_tail_q[BurstIdxW-1:0]),
      clk_i, rst_ni)
  `MVU_ASSERT(ResponseExpected, axi_b_valid_i |-> wb_valid_q[wb_head_q[BurstIdxW-1:0]], clk_i,
              rst_ni)
  `MVU_ASSERT(SingleWriteId, axi_b_valid_i |-> axi_b_i.id == '0, clk_i, rst_ni)
  `MVU_ASSERT(BurstsInRing, wb_tail_q - wb_head_q == (BurstIdxW + 1)'(writes_out_q), clk_i, rst_ni)
  `MVU_ASSERT(OpenBurstHasStore, (wb_valid_q & ~burst_done_q & ~burst_owner_valid) == '0, clk_i,
              rst_ni)
  // The ordering check of the loads finds the next page of a crossing run
  // without a carry past the huge page offset
  `MVU_ASSERT(
      RunInHugePage,
      run_push && run_i.nbytes != '0 |-> ((run_i.addr + PADDR_W'(run_i.nbytes) - 1'b1) >> HUGE_OFFSET_W) == (run_i.addr >> HUGE_OFFSET_W),
      clk_i, rst_ni)
  `MVU_ASSERT(OpenRunHasEntry,
              run_push && !run_i.first |-> sq_valid_q[open_entry] && !sq_closed_q[open_entry],
              clk_i, rst_ni)
  `MVU_ASSERT(FlushedNeverMoved, (sq_valid_q & sq_moved_q & flushed_entries) == '0, clk_i, rst_ni)
  `MVU_ASSERT(NoMoveInKill, move_grant_i |-> !kill_i, clk_i, rst_ni)

endmodule
