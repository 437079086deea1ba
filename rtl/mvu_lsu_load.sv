// Load side of the data unit. Runs of up to four loads enter a short issue
// ring, where mvu_lsu_load_read turns them into AXI read bursts, and a deep run
// ring, which mvu_lsu_load_merge follows to drain the reorder buffer into
// register groups. A permission queue of group ranges asks RQ_LDW for the
// dst-only write permission of each group, and a group is written once its
// permission has come back with the mask bits.
`include "mvu_assert.svh"

module mvu_lsu_load
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 64,
    parameter int unsigned RUN_DEPTH = 32,
    parameter int unsigned ISSUE_DEPTH = 8,
    parameter int unsigned PERM_DEPTH = 8,
    parameter int unsigned MAX_BEATS = 16,
    parameter int unsigned STORE_RUNS = 4,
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

    // Store side, for ordering
    input  logic [     LSU_INSNS-1:0] st_valid_i,
    input  logic [    STORE_RUNS-1:0] pend_valid_i,
    input  logic [    STORE_RUNS-1:0] pend_cross_i,
    input  logic [    LSU_INSN_W-1:0] pend_entry_i [    STORE_RUNS],
    input  logic [         PageW-1:0] pend_page_i  [    STORE_RUNS],
    input  logic [      LineOffW-1:0] pend_first_i [    STORE_RUNS],
    input  logic [      LineOffW-1:0] pend_last_i  [    STORE_RUNS],
    input  logic [AXI_MAX_WRITES-1:0] burst_valid_i,
    input  logic [AXI_MAX_WRITES-1:0] burst_done_i,
    input  logic [    LSU_INSN_W-1:0] burst_entry_i[AXI_MAX_WRITES],
    input  logic [         PageW-1:0] burst_page_i [AXI_MAX_WRITES],
    input  logic [      LineOffW-1:0] burst_first_i[AXI_MAX_WRITES],
    input  logic [      LineOffW-1:0] burst_last_i [AXI_MAX_WRITES],
    output logic [     LSU_INSNS-1:0] ld_valid_o,
    output logic [     LSU_INSNS-1:0] ld_busy_o,
    output logic [       PADDR_W-1:0] ld_low_o     [     LSU_INSNS],
    output logic [       PADDR_W-1:0] ld_high_o    [     LSU_INSNS],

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

  localparam int unsigned RobIdxW = $clog2(ROB_DEPTH);
  localparam int unsigned RunIdxW = $clog2(RUN_DEPTH);
  localparam int unsigned RunPtrW = RunIdxW + 1;
  localparam int unsigned IssueIdxW = $clog2(ISSUE_DEPTH);
  localparam int unsigned IssuePtrW = IssueIdxW + 1;
  localparam int unsigned PermIdxW = $clog2(PERM_DEPTH);
  localparam int unsigned PermPtrW = PermIdxW + 1;
  localparam int unsigned BeatW = 8;
  localparam int unsigned EntryPtrW = LSU_INSN_W + 1;
  localparam int unsigned GroupW = GROUP_IDX_W;

  typedef logic [RunIdxW-1:0] run_idx_t;
  typedef logic [IssueIdxW-1:0] issue_idx_t;
  typedef logic [LSU_INSN_W-1:0] entry_t;

  // Permission range of a load. A segment range counts the groups of field 0
  // and stands for the same groups of every field.
  typedef struct packed {
    entry_t               entry;
    logic [LSU_TAG_W-1:0] tag;
    logic [VREG_W-1:0]    vreg;
    logic [GroupW-1:0]    first_group;
    logic [GroupW-1:0]    last_group;
    logic                 last;
    logic                 seg;
    logic [2:0]           nf;
    logic [1:0]           step;
  } perm_item_t;

  function automatic logic [BeatW-1:0] beats_of(input logic [4:0] offset,
                                                input logic [TXN_BYTES_W-1:0] nbytes);
    logic [TXN_BYTES_W+1:0] span;
    span = (TXN_BYTES_W + 2)'(offset) + (TXN_BYTES_W + 2)'(nbytes) + 'd31;
    return (nbytes == '0) ? '0 : BeatW'(span >> 5);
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

  // Load table, program order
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

  // Issue ring entries keep only the fields the read stage uses because
  // synthesis keeps that stage as its own module and would otherwise hold every
  // field of a mem_txn_t here in flops.
  typedef struct packed {
    logic [PADDR_W-1:0]     addr;
    logic [TXN_BYTES_W-1:0] nbytes;
    logic                   first;
    logic                   ordered;
  } issue_run_t;

  issue_run_t issue_q  [ISSUE_DEPTH];
  mem_txn_t   issue_run[ISSUE_DEPTH];

  always_comb begin
    for (int index = 0; index < ISSUE_DEPTH; index++) begin
      issue_run[index] = '0;
      issue_run[index].addr = issue_q[index].addr;
      issue_run[index].nbytes = issue_q[index].nbytes;
      issue_run[index].first = issue_q[index].first;
      issue_run[index].ordered = issue_q[index].ordered;
    end
  end

  entry_t   issue_entry_q[ISSUE_DEPTH];
  run_idx_t issue_ring_q [ISSUE_DEPTH];
  logic [IssuePtrW-1:0] issue_head_q, issue_tail_q, issue_ar;

  // Permission queue
  perm_item_t perm_q[PERM_DEPTH];
  logic [PermPtrW-1:0] perm_head_q, perm_tail_q;

  // Run ring pointers
  logic [RunPtrW-1:0] run_head_q, run_tail_q;

  logic entry_full;
  entry_t tail_entry, open_entry, head_entry;
  logic [RunPtrW-1:0] run_count;
  logic run_full, issue_full, issue_free, perm_full;
  logic [LSU_TAG_W-1:0] push_tag;

  assign entry_full = (lq_tail_q - lq_head_q) == EntryPtrW'(LSU_INSNS);
  assign tail_entry = lq_tail_q[LSU_INSN_W-1:0];
  assign open_entry = tail_entry - 1'b1;
  assign head_entry = lq_head_q[LSU_INSN_W-1:0];
  assign run_count  = run_tail_q - run_head_q;
  assign run_full   = run_count == RunPtrW'(RUN_DEPTH);
  assign issue_full = (issue_tail_q - issue_head_q) == IssuePtrW'(ISSUE_DEPTH);
  assign issue_free = issue_head_q != issue_ar;
  assign perm_full  = (perm_tail_q - perm_head_q) == PermPtrW'(PERM_DEPTH);

  // Live entries
  logic [LSU_INSNS-1:0] entry_live;

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      entry_live[index] = lq_valid_q[index] && !lq_dead_q[index] &&
          !(flush_i.valid && flush_i.slots[lq_slot_q[index]]);
    end
  end

  // Intake
  logic   run_push;
  entry_t push_entry;

  assign run_ready_o = rst_ni && !run_full && !issue_full && !perm_full &&
      (!run_i.first || !entry_full);
  assign run_push = run_valid_i && run_ready_o;
  assign push_entry = run_i.first ? tail_entry : open_entry;
  assign push_tag = run_i.first ? tag_q : lq_tag_q[open_entry];


  // Read bursts
  logic [BeatW-1:0] run_issued[RUN_DEPTH];
  logic [RUN_DEPTH-1:0] run_ar_done, run_reuse;
  logic   reuse;
  entry_t reuse_entry;
  logic rob_write, rob_pop;
  logic [RobIdxW-1:0] rob_write_index;
  entry_t rob_write_entry;
  logic [GROUP_W-1:0] rob_write_data;
  logic read_idle;
  entry_t move_entry;

  mvu_lsu_load_read #(
      .ROB_DEPTH  (ROB_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .MAX_BEATS  (MAX_BEATS),
      .BEAT_W     (BeatW),
      .STORE_RUNS (STORE_RUNS)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_run_i      (issue_run),
      .issue_entry_i    (issue_entry_q),
      .issue_ring_i     (issue_ring_q),
      .issue_push_i     (run_push),
      .issue_tail_i     (issue_tail_q),
      .issue_ar_o       (issue_ar),
      .run_push_index_i (run_tail_q[RunIdxW-1:0]),
      .run_issued_o     (run_issued),
      .run_ar_done_o    (run_ar_done),
      .run_reuse_o      (run_reuse),
      .reuse_o          (reuse),
      .reuse_entry_o    (reuse_entry),
      .entry_live_i     (entry_live),
      .entry_older_i    (lq_older_q),
      .entry_moved_i    (lq_moved_q),
      .move_req_o       (move_req_o),
      .move_entry_o     (move_entry),
      .move_grant_i     (move_grant_i),
      .pend_valid_i     (pend_valid_i),
      .pend_cross_i     (pend_cross_i),
      .pend_entry_i     (pend_entry_i),
      .pend_page_i      (pend_page_i),
      .pend_first_i     (pend_first_i),
      .pend_last_i      (pend_last_i),
      .burst_valid_i    (burst_valid_i),
      .burst_done_i     (burst_done_i),
      .burst_entry_i    (burst_entry_i),
      .burst_page_i     (burst_page_i),
      .burst_first_i    (burst_first_i),
      .burst_last_i     (burst_last_i),
      .rob_write_o      (rob_write),
      .rob_write_index_o(rob_write_index),
      .rob_write_entry_o(rob_write_entry),
      .rob_write_data_o (rob_write_data),
      .rob_pop_i        (rob_pop),
      .axi_ar_valid_o   (axi_ar_valid_o),
      .axi_ar_ready_i   (axi_ar_ready_i),
      .axi_ar_o         (axi_ar_o),
      .axi_r_valid_i    (axi_r_valid_i),
      .axi_r_ready_o    (axi_r_ready_o),
      .axi_r_i          (axi_r_i),
      .err_valid_o      (err_valid_o),
      .err_addr_o       (err_addr_o),
      .idle_o           (read_idle)
  );

  // Reorder buffer drain and merge
  logic   run_retire;
  entry_t run_retire_entry;
  logic group_valid, group_pop, group_write, group_done, group_final;
  logic [GroupW-1:0] group_index;
  logic [GROUP_W-1:0] group_data;
  logic [GROUP_BYTES-1:0] group_bytes;
  entry_t group_entry;
  logic [LSU_TAG_W-1:0] group_tag;

  mvu_lsu_load_merge #(
      .ROB_DEPTH(ROB_DEPTH),
      .RUN_DEPTH(RUN_DEPTH),
      .BEAT_W   (BeatW)
  ) u_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_push_i        (run_push),
      .run_tail_i        (run_tail_q),
      .run_push_data_i   (run_i),
      .run_push_entry_i  (push_entry),
      .run_push_tag_i    (push_tag),
      .run_issued_i      (run_issued),
      .run_ar_done_i     (run_ar_done),
      .run_reuse_i       (run_reuse),
      .entry_live_i      (entry_live),
      .entry_tag_i       (lq_tag_q),
      .rob_write_i       (rob_write),
      .rob_write_index_i (rob_write_index),
      .rob_write_data_i  (rob_write_data),
      .rob_pop_o         (rob_pop),
      .run_retire_o      (run_retire),
      .run_retire_entry_o(run_retire_entry),
      .group_valid_o     (group_valid),
      .group_pop_i       (group_pop),
      .group_write_o     (group_write),
      .group_done_o      (group_done),
      .group_final_o     (group_final),
      .group_index_o     (group_index),
      .group_data_o      (group_data),
      .group_bytes_o     (group_bytes),
      .group_entry_o     (group_entry),
      .group_tag_o       (group_tag)
  );

  // Permission queue intake. A run that continues the newest range extends it
  // unless that range is already being asked for.
  logic [GroupW-1:0] push_first_group, push_last_group;
  logic [VRF_BYTE_W-1:0] push_last_byte;
  logic [  PermIdxW-1:0] perm_newest;
  logic perm_extend, perm_push;

  assign push_last_byte = run_i.vrf_byte + VRF_BYTE_W'(run_i.nbytes) - 1'b1;
  assign perm_newest = PermIdxW'(perm_tail_q - 1'b1);
  assign perm_extend = (perm_tail_q - perm_head_q) >= PermPtrW'(2) &&
      perm_q[perm_newest].tag == push_tag && perm_q[perm_newest].vreg == run_i.vreg &&
      (push_first_group == perm_q[perm_newest].last_group ||
       push_first_group == perm_q[perm_newest].last_group + 1'b1);

  // A segment run asks for every field of each group it touches. Its first
  // group was already asked for when the previous run of the load ended in it.
  logic seg_seen_q;
  logic [2:0] seg_group_q;
  logic [2:0] seg_first, seg_last;
  logic seg_covered;

  assign seg_first = run_i.seg_first[7:5];
  assign seg_last = run_i.seg_last[7:5];
  assign seg_covered = !run_i.first && seg_seen_q && seg_group_q == seg_first;

  always_comb begin
    push_first_group = GroupW'(run_i.vrf_byte >> 5);
    push_last_group  = GroupW'(push_last_byte >> 5);
    if (run_i.seg) begin
      push_first_group = {run_i.vreg, 1'b0} + GroupW'(seg_first) + GroupW'(seg_covered);
      push_last_group  = {run_i.vreg, 1'b0} + GroupW'(seg_last);
    end
  end

  assign perm_push = run_push && run_i.nbytes != '0 &&
      !(run_i.seg && seg_covered && seg_first == seg_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_seen_q  <= 1'b0;
      seg_group_q <= '0;
    end else if (run_push && run_i.seg && run_i.nbytes != '0) begin
      seg_seen_q  <= 1'b1;
      seg_group_q <= seg_last;
    end else if (run_push && run_i.first) begin
      seg_seen_q <= 1'b0;
    end
  end

  // Permission requests in write order
  perm_item_t perm_item;
  logic perm_active, perm_skip, perm_issue, perm_repeat, perm_item_done;
  logic perm_started_q;
  logic [GroupW-1:0] perm_group_q, perm_group, perm_ask;
  logic [2:0] perm_field_q;
  logic perm_group_end;
  logic perm_last_valid_q;
  logic [GroupW-1:0] perm_last_group_q;
  logic [LSU_TAG_W-1:0] perm_last_tag_q;
  logic lw_rq_valid_q;
  op_req_t lw_rq_q;
  logic lw_rq_flushed;

  assign perm_item = perm_q[perm_head_q[PermIdxW-1:0]];
  assign perm_active = perm_head_q != perm_tail_q;
  // A flushed load's entry can be reused before we pass its last ranges.
  assign perm_skip = !entry_live[perm_item.entry] || lq_tag_q[perm_item.entry] != perm_item.tag;
  assign perm_group = perm_started_q ? perm_group_q : perm_item.first_group;
  assign perm_ask = perm_group + (GroupW'(perm_field_q) << (perm_item.step + 1'b1));
  assign perm_group_end = !perm_item.seg || perm_field_q == perm_item.nf;
  assign perm_repeat = !perm_item.seg && perm_last_valid_q && perm_last_group_q == perm_group &&
      perm_last_tag_q == perm_item.tag;
  assign perm_issue = perm_active && !perm_skip && !perm_repeat && (!lw_rq_valid_q || lw_rq_ready_i);
  assign perm_item_done = perm_active && (perm_skip ||
      ((perm_issue || perm_repeat) && perm_group == perm_item.last_group && perm_group_end));

  // Register file writes
  logic write_live, write_stale_opnd, write_go;
  logic wr_valid_q;
  wr_req_t wr_q;
  entry_t wr_entry_q;
  logic cpl_pend_q;
  entry_t cpl_entry_q;

  assign write_live = entry_live[group_entry] && lq_tag_q[group_entry] == group_tag;
  assign write_stale_opnd = group_valid && write_live && group_write && lw_opnd_valid_i &&
      lw_opnd_i.ctx[CTX_W-1-:LSU_TAG_W] != group_tag;

  always_comb begin
    write_go = 1'b0;
    if (group_valid && write_live && !(group_done && cpl_pend_q)) begin
      if (group_write) begin
        if (lw_opnd_valid_i && !write_stale_opnd && (!wr_valid_q || wr_ready_i)) begin
          write_go = 1'b1;
        end
      end else begin
        write_go = 1'b1;
      end
    end
  end

  assign group_pop = group_valid && (!write_live || write_go);
  assign lw_opnd_ready_o = rst_ni && (write_stale_opnd || (write_go && group_write));
  assign move_slot_o = lq_slot_q[move_entry];

  // Completion once the last group write is taken. A load that wrote nothing
  // can be flushed while its completion waits, and then it never completes.
  logic cpl_live;

  assign cpl_live = entry_live[cpl_entry_q];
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
            RunPtrW'(run_retire && run_retire_entry == entry_t'(index));
      end

      // Shared line counts one beat
      for (int index = 0; index < LSU_INSNS; index++) begin
        if ((rob_write && rob_write_entry == entry_t'(index)) ||
            (reuse && reuse_entry == entry_t'(index))) begin
          lq_received_q[index] <= lq_received_q[index] +
              BeatW'(rob_write && rob_write_entry == entry_t'(index)) +
              BeatW'(reuse && reuse_entry == entry_t'(index));
        end
      end

      if (move_grant_i) begin
        lq_moved_q[move_entry] <= 1'b1;
      end

      if (entry_free_live || entry_free_dead) begin
        lq_valid_q[head_entry] <= 1'b0;
        lq_head_q <= lq_head_q + 1'b1;
      end
    end
  end

  // Ring and queue positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_head_q <= '0;
      issue_tail_q <= '0;
      run_head_q   <= '0;
      run_tail_q   <= '0;
      perm_head_q  <= '0;
      perm_tail_q  <= '0;
    end else begin
      if (run_push) begin
        issue_tail_q <= issue_tail_q + 1'b1;
        run_tail_q   <= run_tail_q + 1'b1;
      end
      if (perm_push && !perm_extend) begin
        perm_tail_q <= perm_tail_q + 1'b1;
      end
      if (perm_item_done) begin
        perm_head_q <= perm_head_q + 1'b1;
      end
      if (issue_free) begin
        issue_head_q <= issue_head_q + 1'b1;
      end
      if (run_retire) begin
        run_head_q <= run_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_push) begin
      issue_q[issue_tail_q[IssueIdxW-1:0]] <= '{
          addr: run_i.addr,
          nbytes: run_i.nbytes,
          first: run_i.first,
          ordered: run_i.ordered
      };
      issue_entry_q[issue_tail_q[IssueIdxW-1:0]] <= push_entry;
      issue_ring_q[issue_tail_q[IssueIdxW-1:0]] <= run_tail_q[RunIdxW-1:0];
    end
    if (perm_push && perm_extend) begin
      perm_q[perm_newest].last_group <= push_last_group;
      perm_q[perm_newest].last <= run_i.last;
    end else if (perm_push) begin
      perm_q[perm_tail_q[PermIdxW-1:0]] <= '{
          entry: push_entry,
          tag: push_tag,
          vreg: run_i.vreg,
          first_group: push_first_group,
          last_group: push_last_group,
          last: run_i.last,
          seg: run_i.seg,
          nf: run_i.seg_nf,
          step: run_i.seg_step
      };
    end
  end

  // Permission requests, writes and completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_started_q <= 1'b0;
      perm_group_q <= '0;
      perm_field_q <= '0;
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
      if (perm_issue) begin
        lw_rq_valid_q <= 1'b1;
        lw_rq_q <= '0;
        lw_rq_q.slot <= lq_slot_q[perm_item.entry];
        lw_rq_q.ctx <= {perm_item.tag, (CTX_W - LSU_TAG_W)'(perm_ask)};
        lw_rq_q.mask_valid <= lq_masked_q[perm_item.entry];
        lw_rq_q.mask_base <= group_first_elem(
            perm_group, perm_item.vreg, lq_eew_q[perm_item.entry]
        );
        lw_rq_q.mask_last <= lq_masked_q[perm_item.entry] && perm_item.last &&
            perm_group == perm_item.last_group && perm_group_end;
        lw_rq_q.dst_valid <= 1'b1;
        lw_rq_q.dst_group <= perm_ask;
        perm_last_valid_q <= 1'b1;
        perm_last_group_q <= perm_ask;
        perm_last_tag_q <= perm_item.tag;
      end else if (lw_rq_ready_i || lw_rq_flushed) begin
        // A request of a flushed slot is withdrawn because the sequencer drops
        // that slot.
        lw_rq_valid_q <= 1'b0;
      end
      if (perm_item_done) begin
        perm_started_q <= 1'b0;
        perm_field_q   <= '0;
      end else if (perm_issue && !perm_group_end) begin
        perm_started_q <= 1'b1;
        perm_group_q   <= perm_group;
        perm_field_q   <= perm_field_q + 1'b1;
      end else if (perm_issue || (perm_active && perm_repeat)) begin
        perm_started_q <= 1'b1;
        perm_group_q   <= perm_group + 1'b1;
        perm_field_q   <= '0;
      end

      if (write_go && group_write) begin
        wr_valid_q <= 1'b1;
        wr_q.slot <= lq_slot_q[group_entry];
        wr_q.group <= group_index;
        wr_q.kind <= WR_FULL;
        wr_q.half <= 1'b0;
        wr_q.bit_offset <= '0;
        wr_q.data <= group_data;
        wr_q.be <= group_bytes & (lq_masked_q[group_entry] ? mask_bytes(
            lw_opnd_i.mask, lq_eew_q[group_entry]
        ) : '1);
        // A group is final once its top byte is written or the load closes,
        // because segment runs come back to a field's group until then.
        wr_q.last <= group_done || group_final || group_bytes[GROUP_BYTES-1];
        wr_entry_q <= group_entry;
      end else if (wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end

      if (write_go && group_done) begin
        cpl_pend_q  <= 1'b1;
        cpl_entry_q <= group_entry;
      end else if (entry_free_live || (cpl_pend_q && !cpl_live)) begin
        cpl_pend_q <= 1'b0;
      end
    end
  end

  assign lw_rq_flushed = flush_i.valid && flush_i.slots[lw_rq_q.slot];
  assign lw_rq_valid_o = lw_rq_valid_q;
  assign lw_rq_o = lw_rq_q;
  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;

  // Store side ordering view
  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      ld_valid_o[index] = lq_valid_q[index];
      ld_busy_o[index] = lq_valid_q[index] && !lq_dead_q[index] && lq_has_range_q[index] &&
          !(lq_closed_q[index] && lq_received_q[index] == lq_expected_q[index]);
      ld_low_o[index] = lq_low_q[index];
      ld_high_o[index] = lq_high_q[index];
    end
  end

  assign idle_o = lq_valid_q == '0 && read_idle && run_count == '0 &&
      issue_tail_q == issue_head_q && perm_tail_q == perm_head_q && !wr_valid_q && !cpl_pend_q &&
      !lw_rq_valid_q;

  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(LwReqStable,
              lw_rq_valid_o && !lw_rq_ready_i && !lw_rq_flushed |=> lw_rq_valid_o && $stable
              (lw_rq_o), clk_i, rst_ni)
  `MVU_ASSERT(OpenRunHasEntry,
              run_push && !run_i.first |-> lq_valid_q[open_entry] && !lq_closed_q[open_entry],
              clk_i, rst_ni)
  `MVU_ASSERT(PermissionMatchesGroup,
              write_go && group_write |-> lw_opnd_i.ctx[GroupW-1:0] == group_index, clk_i, rst_ni)
  logic [LSU_INSNS-1:0] flushed_entries;

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) begin
      flushed_entries[index] = flush_i.valid && flush_i.slots[lq_slot_q[index]];
    end
  end

  // The read side marks its runs in the run ring by slot, so every ring keeps a
  // run until each pointer that works on it has passed.
  logic [RunIdxW-1:0] ar_ring_offset;

  assign ar_ring_offset = issue_ring_q[issue_ar[IssueIdxW-1:0]] - run_head_q[RunIdxW-1:0];

  `MVU_ASSERT(ReadSideInIssueRing,
              IssuePtrW'(issue_ar - issue_head_q) <= IssuePtrW'(issue_tail_q - issue_head_q),
              clk_i, rst_ni)
  `MVU_ASSERT(ReadRunStillInRing,
              issue_ar != issue_tail_q |-> RunPtrW'(ar_ring_offset) < run_count, clk_i, rst_ni)
  `MVU_ASSERT(PermQueueBounded, PermPtrW'(perm_tail_q - perm_head_q) <= PermPtrW'(PERM_DEPTH),
              clk_i, rst_ni)
  `MVU_ASSERT(FlushedNeverMoved, (lq_valid_q & lq_moved_q & flushed_entries) == '0, clk_i, rst_ni)
  `MVU_ASSERT(CplIsOldest, entry_free_live |-> cpl_entry_q == head_entry, clk_i, rst_ni)
  `MVU_ASSERT(NoMoveInKill, move_grant_i |-> !kill_i, clk_i, rst_ni)
  // Writes only after first move
  `MVU_ASSERT(WriteOnlyMoved, write_go && group_write |-> lq_moved_q[group_entry], clk_i, rst_ni)

endmodule
