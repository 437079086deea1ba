// AXI read side of the load path. We walk the issue ring and split each run
// into INCR bursts of up to MAX_BEATS beats that never cross a 4 KiB boundary,
// one burst per free read id, and reserve the burst's reorder buffer slots at
// issue. A run waits while an older store still has to write bytes of its
// lines, and an ordered run waits until every earlier read has returned. A
// one-beat run inside the line its predecessor read last reads nothing and
// takes that beat again at the drain.
`include "mvu_assert.svh"

module mvu_lsu_load_read
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 64,
    parameter int unsigned RUN_DEPTH = 32,
    parameter int unsigned ISSUE_DEPTH = 8,
    parameter int unsigned MAX_BEATS = 16,
    parameter int unsigned BEAT_W = 8,
    parameter int unsigned STORE_RUNS = 4,
    localparam int unsigned RobIdxW = $clog2(ROB_DEPTH),
    localparam int unsigned RunIdxW = $clog2(RUN_DEPTH),
    localparam int unsigned IssuePtrW = $clog2(ISSUE_DEPTH) + 1,
    localparam int unsigned PageW = PADDR_W - AXI_BOUNDARY_W,
    localparam int unsigned LineOffW = AXI_BOUNDARY_W - 5
) (
    input logic clk_i,
    // The read data ready is gated with the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Issue ring, run ring and load table
    // Only some fields of a run are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_txn_t                  issue_run_i     [ISSUE_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [LSU_INSN_W-1:0] issue_entry_i   [ISSUE_DEPTH],
    input  logic     [   RunIdxW-1:0] issue_ring_i    [ISSUE_DEPTH],
    input  logic                      issue_push_i,
    input  logic     [ IssuePtrW-1:0] issue_tail_i,
    output logic     [ IssuePtrW-1:0] issue_ar_o,
    input  logic     [   RunIdxW-1:0] run_push_index_i,
    output logic     [    BEAT_W-1:0] run_issued_o    [  RUN_DEPTH],
    output logic     [ RUN_DEPTH-1:0] run_ar_done_o,
    output logic     [ RUN_DEPTH-1:0] run_reuse_o,
    output logic                      reuse_o,
    output logic     [LSU_INSN_W-1:0] reuse_entry_o,
    input  logic     [ LSU_INSNS-1:0] entry_live_i,
    input  logic     [ LSU_INSNS-1:0] entry_older_i   [  LSU_INSNS],

    // First move at first grant
    input  logic [ LSU_INSNS-1:0] entry_moved_i,
    output logic                  move_req_o,
    output logic [LSU_INSN_W-1:0] move_entry_o,
    input  logic                  move_grant_i,

    // Store side, for ordering
    input logic [    STORE_RUNS-1:0] pend_valid_i,
    input logic [    STORE_RUNS-1:0] pend_cross_i,
    input logic [    LSU_INSN_W-1:0] pend_entry_i [    STORE_RUNS],
    input logic [         PageW-1:0] pend_page_i  [    STORE_RUNS],
    input logic [      LineOffW-1:0] pend_first_i [    STORE_RUNS],
    input logic [      LineOffW-1:0] pend_last_i  [    STORE_RUNS],
    input logic [AXI_MAX_WRITES-1:0] burst_valid_i,
    input logic [AXI_MAX_WRITES-1:0] burst_done_i,
    input logic [    LSU_INSN_W-1:0] burst_entry_i[AXI_MAX_WRITES],
    input logic [         PageW-1:0] burst_page_i [AXI_MAX_WRITES],
    input logic [      LineOffW-1:0] burst_first_i[AXI_MAX_WRITES],
    input logic [      LineOffW-1:0] burst_last_i [AXI_MAX_WRITES],

    // Reorder buffer
    output logic                  rob_write_o,
    output logic [   RobIdxW-1:0] rob_write_index_o,
    output logic [LSU_INSN_W-1:0] rob_write_entry_o,
    output logic [   GROUP_W-1:0] rob_write_data_o,
    input  logic                  rob_pop_i,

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
  localparam int unsigned RobCountW = RobIdxW + 1;
  localparam int unsigned IssueIdxW = $clog2(ISSUE_DEPTH);
  localparam int unsigned IdCountW = $clog2(MAX_BEATS);
  localparam int unsigned LineW = PADDR_W - 5;
  localparam int unsigned HugeLowW = HUGE_OFFSET_W - AXI_BOUNDARY_W;

  typedef logic [RunIdxW-1:0] run_idx_t;
  typedef logic [IssueIdxW-1:0] issue_idx_t;
  typedef logic [LSU_INSN_W-1:0] entry_t;

  function automatic logic [BEAT_W-1:0] beats_of(input logic [4:0] offset,
                                                 input logic [TXN_BYTES_W-1:0] nbytes);
    logic [TXN_BYTES_W+1:0] span;
    span = (TXN_BYTES_W + 2)'(offset) + (TXN_BYTES_W + 2)'(nbytes) + 'd31;
    return (nbytes == '0) ? '0 : BEAT_W'(span >> 5);
  endfunction

  // Run progress
  logic [BEAT_W-1:0] run_issued_q[RUN_DEPTH];
  logic [RUN_DEPTH-1:0] run_ar_done_q, run_reuse_q;
  logic [IssuePtrW-1:0] issue_ar_q;

  // Read ids. A burst keeps its next reorder buffer slot, its load entry and
  // its first line, which is the bus error address. The lines sit in a RAM, so
  // an error's line comes out in the cycle after its beat.
  logic [NumIds-1:0] id_busy_q;
  logic [RobIdxW-1:0] id_next_q[NumIds];
  logic [IdCountW-1:0] id_count_q[NumIds];
  logic [BEAT_W-1:0] id_len_q[NumIds];
  entry_t id_entry_q[NumIds];
  logic [LineW-1:0] err_line;

  // Reorder buffer space
  logic [RobIdxW-1:0] rob_tail_q;
  logic [RobCountW-1:0] rob_used_q;

  // Burst issue
  issue_idx_t ar_idx;
  run_idx_t ar_ring;
  // Only some fields of a run are used at each step
  /* verilator lint_off UNUSEDSIGNAL */
  mem_txn_t ar_run;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t ar_entry;
  logic ar_active, ar_skip, ar_ready, ar_needs_move, ar_issue;
  logic ar_started_q;
  logic [PADDR_W-1:0] ar_next_q, ar_addr;
  logic [BEAT_W-1:0] ar_left_q, ar_left, ar_len, to_boundary;
  logic id_free;
  logic [AXI_ID_W-1:0] free_id;
  logic order_ok, reads_returned;
  logic ar_reuse, line_valid_q;
  logic [LineW-1:0] line_q;
  logic [AXI_BOUNDARY_W:0] ar_run_end;
  logic [PageW-1:0] ar_page;
  logic [LineOffW-1:0] ar_first, ar_last;
  logic ar_valid_q;
  axi_ar_t ar_q;

  assign ar_idx = issue_ar_q[IssueIdxW-1:0];
  assign ar_run = issue_run_i[ar_idx];
  assign ar_entry = issue_entry_i[ar_idx];
  assign ar_ring = issue_ring_i[ar_idx];
  assign ar_active = issue_ar_q != issue_tail_i;
  assign ar_skip = ar_run.nbytes == '0 || !entry_live_i[ar_entry];
  assign ar_addr = ar_started_q ? ar_next_q : {ar_run.addr[PADDR_W-1:5], 5'b0};
  assign ar_left = ar_started_q ? ar_left_q : beats_of(ar_run.addr[4:0], ar_run.nbytes);
  assign to_boundary = BEAT_W'((13'h1000 - 13'(ar_addr[AXI_BOUNDARY_W-1:0])) >> 5);

  // Lines of the run inside the page of this burst. A run of a huge page may
  // go on into the next 4 KiB page, and the lines there are checked with its
  // later bursts.
  assign ar_run_end = (AXI_BOUNDARY_W + 1)'(ar_run.addr[AXI_BOUNDARY_W-1:0]) +
      (AXI_BOUNDARY_W + 1)'(ar_run.nbytes) - 1'b1;
  assign ar_page = ar_addr[PADDR_W-1:AXI_BOUNDARY_W];
  assign ar_first = ar_addr[AXI_BOUNDARY_W-1:5];
  assign ar_last = ar_run_end[AXI_BOUNDARY_W] && ar_addr[AXI_BOUNDARY_W] ==
      ar_run.addr[AXI_BOUNDARY_W] ? '1 : ar_run_end[AXI_BOUNDARY_W-1:5];

  // The line read last belongs to the previous run, which is of the same load
  // unless this run is a first one. Ordered runs always read.
  assign ar_reuse = ar_active && !ar_skip && !ar_started_q && !ar_run.first && !ar_run.ordered &&
      line_valid_q && ar_run.addr[PADDR_W-1:5] == line_q &&
      beats_of(
      ar_run.addr[4:0], ar_run.nbytes
  ) == BEAT_W'(1);

  always_comb begin
    ar_len = ar_left;
    if (ar_len > BEAT_W'(MAX_BEATS)) begin
      ar_len = BEAT_W'(MAX_BEATS);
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

  // A burst waits while an older store has runs or unanswered bursts on its
  // lines. Bursts of completed stores count whatever their age, which is safe
  // because a younger store cannot write the bytes of this load before it has
  // all its data. We check whole lines because a later run of the load may take
  // its bytes from this read.
  // A pending run that goes on into the next page stays in its huge page, so
  // that page differs from its own in the low page bits only.
  always_comb begin
    order_ok = 1'b1;
    for (int index = 0; index < STORE_RUNS; index++) begin
      logic huge_same, own_page, next_page;
      huge_same = ar_page[PageW-1:HugeLowW] == pend_page_i[index][PageW-1:HugeLowW];
      own_page = huge_same && ar_page[HugeLowW-1:0] == pend_page_i[index][HugeLowW-1:0] &&
          pend_first_i[index] <= ar_last && (pend_cross_i[index] || ar_first <= pend_last_i[index]);
      next_page = huge_same && pend_cross_i[index] &&
          ar_page[HugeLowW-1:0] == pend_page_i[index][HugeLowW-1:0] + 1'b1 &&
          ar_first <= pend_last_i[index];
      if (pend_valid_i[index] && entry_older_i[ar_entry][pend_entry_i[index]] &&
          (own_page || next_page)) begin
        order_ok = 1'b0;
      end
    end
    for (int index = 0; index < AXI_MAX_WRITES; index++) begin
      if (burst_valid_i[index] &&
          (burst_done_i[index] || entry_older_i[ar_entry][burst_entry_i[index]]) &&
          burst_page_i[index] == ar_page && ar_first <= burst_last_i[index] &&
          burst_first_i[index] <= ar_last) begin
        order_ok = 1'b0;
      end
    end
  end

  // Ordered run goes out alone
  assign reads_returned = id_busy_q == '0;

  assign ar_ready = ar_active && !ar_skip && !ar_reuse && id_free && order_ok &&
      (!ar_run.ordered || reads_returned) &&
      RobCountW'(ROB_DEPTH) - rob_used_q >= RobCountW'(ar_len) &&
      (!ar_valid_q || axi_ar_ready_i);

  // The first burst of a load is its first move. It is granted in the cycle
  // before AR valid rises because the AR channel leaves from a register.
  assign ar_needs_move = !entry_moved_i[ar_entry];
  assign move_req_o = ar_ready && ar_needs_move;
  assign move_entry_o = ar_entry;
  assign ar_issue = ar_ready && (!ar_needs_move || move_grant_i);

  // Read beats. The error interrupt still sees the beat in its transfer cycle
  // because it must rise in the next one.
  logic r_take;
  logic r_beat;
  logic [AXI_ID_W-1:0] beat_id_q;
  logic beat_last_q;
  logic [GROUP_W-1:0] beat_data_q;

  assign axi_r_ready_o = rst_ni;
  assign r_take = axi_r_valid_i && axi_r_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat <= 1'b0;
    end else begin
      r_beat <= r_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      beat_id_q   <= axi_r_i.id;
      beat_last_q <= axi_r_i.last;
      beat_data_q <= axi_r_i.data;
    end
  end

  // Run progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ar_q <= '0;
      run_ar_done_q <= '0;
      run_reuse_q <= '0;
      line_valid_q <= 1'b0;
      line_q <= '0;
    end else begin
      if (issue_push_i) begin
        run_ar_done_q[run_push_index_i] <= 1'b0;
        run_reuse_q[run_push_index_i]   <= 1'b0;
      end
      if (ar_active && (ar_skip || ar_reuse || (ar_issue && ar_len == ar_left))) begin
        run_ar_done_q[ar_ring] <= 1'b1;
        run_reuse_q[ar_ring] <= ar_reuse;
        issue_ar_q <= issue_ar_q + 1'b1;
      end
      if (ar_issue) begin
        line_valid_q <= 1'b1;
        line_q <= ar_addr[PADDR_W-1:5] + LineW'(ar_len - 1'b1);
      end else if (ar_active && ar_skip) begin
        line_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_push_i) begin
      run_issued_q[run_push_index_i] <= '0;
    end
    if (ar_issue) begin
      run_issued_q[ar_ring] <= run_issued_q[ar_ring] + ar_len;
    end
  end

  // Burst issue, ids, buffer space
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      ar_started_q <= 1'b0;
      ar_next_q <= '0;
      ar_left_q <= '0;
      id_busy_q <= '0;
      rob_tail_q <= '0;
      rob_used_q <= '0;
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
      if (r_beat && beat_last_q) begin
        id_busy_q[beat_id_q] <= 1'b0;
      end

      rob_used_q <= rob_used_q + (ar_issue ? RobCountW'(ar_len) : '0) - RobCountW'(rob_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_issue) begin
      id_next_q[free_id]  <= rob_tail_q;
      id_count_q[free_id] <= '0;
      id_len_q[free_id]   <= ar_len;
      id_entry_q[free_id] <= ar_entry;
    end
    if (r_beat) begin
      id_next_q[beat_id_q]  <= id_next_q[beat_id_q] + 1'b1;
      id_count_q[beat_id_q] <= id_count_q[beat_id_q] + 1'b1;
    end
  end

  assign run_issued_o = run_issued_q;
  assign run_ar_done_o = run_ar_done_q;
  assign run_reuse_o = run_reuse_q;
  assign reuse_o = ar_reuse;
  assign reuse_entry_o = ar_entry;
  assign rob_write_o = r_beat;
  assign rob_write_index_o = id_next_q[beat_id_q];
  assign rob_write_entry_o = id_entry_q[beat_id_q];
  assign rob_write_data_o = beat_data_q;
  assign axi_ar_valid_o = ar_valid_q;
  assign axi_ar_o = ar_q;

  // Bus errors on read data
  assign err_valid_o = r_take && axi_r_i.resp[1];
  assign err_addr_o = {err_line, 5'b0};

  // An id is written only while it is free and stays busy until its last beat
  // has left the take stage, so no id is written as it is read.
  mvu_ram_1r1w #(
      .DEPTH(NumIds),
      .WIDTH(LineW)
  ) u_lines (
      .clk_i    (clk_i),
      .rd_en_i  (err_valid_o),
      .rd_addr_i(axi_r_i.id),
      .rd_data_o(err_line),
      .wr_en_i  (ar_issue),
      .wr_addr_i(free_id),
      .wr_data_i(ar_addr[PADDR_W-1:5]),
      .wr_mask_i('1)
  );
  assign issue_ar_o = issue_ar_q;

  assign idle_o = id_busy_q == '0 && !ar_valid_q;

  `MVU_ASSERT_STABLE(ArStable, axi_ar_valid_o, axi_ar_ready_i, axi_ar_o, clk_i, rst_ni)
  `MVU_ASSERT(ReadIdBusy, axi_r_valid_i |-> id_busy_q[axi_r_i.id], clk_i, rst_ni)
  `MVU_ASSERT(
      ReadLastMatchesLen,
      r_beat |-> beat_last_q == (BEAT_W'(id_count_q[beat_id_q]) + 1'b1 == id_len_q[beat_id_q]),
      clk_i, rst_ni)
  `MVU_ASSERT(RobNoOverflow, rob_used_q <= RobCountW'(ROB_DEPTH), clk_i, rst_ni)
  `MVU_ASSERT(RobPopHasBeat, rob_pop_i |-> rob_used_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(PushNotUnderIssue,
              issue_push_i |-> !ar_active || issue_tail_i[IssueIdxW-1:0] != ar_idx, clk_i, rst_ni)
  `MVU_ASSERT(OrderedAlone, ar_issue && ar_run.ordered |-> id_busy_q == '0, clk_i, rst_ni)

endmodule
