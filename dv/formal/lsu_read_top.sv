// Proof harness of the load path's read side at a small size, every input free within the assumptions of its checker
module lsu_read_top
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 8,
    parameter int unsigned RUN_DEPTH = 4,
    parameter int unsigned ISSUE_DEPTH = 2,
    parameter int unsigned MAX_BEATS = 4,
    localparam int unsigned RunIdxW = $clog2(RUN_DEPTH),
    localparam int unsigned IssuePtrW = $clog2(ISSUE_DEPTH) + 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input mem_txn_t                  issue_run     [ISSUE_DEPTH],
    input logic     [LSU_INSN_W-1:0] issue_entry   [ISSUE_DEPTH],
    input logic     [   RunIdxW-1:0] issue_ring    [ISSUE_DEPTH],
    input logic                      issue_push,
    input logic     [ IssuePtrW-1:0] issue_tail,
    input logic     [   RunIdxW-1:0] run_push_index,
    input logic     [ LSU_INSNS-1:0] entry_live,
    input logic     [ LSU_INSNS-1:0] entry_older   [  LSU_INSNS],
    input logic     [ LSU_INSNS-1:0] entry_moved,
    input logic                      move_grant,
    input logic     [ LSU_INSNS-1:0] st_busy,
    input logic     [   PADDR_W-1:0] st_low        [  LSU_INSNS],
    input logic     [   PADDR_W-1:0] st_high       [  LSU_INSNS],
    input logic     [           1:0] span_valid,
    input logic     [   PADDR_W-1:0] span_low      [          2],
    input logic     [   PADDR_W-1:0] span_high     [          2],
    input logic                      rob_pop,
    input logic                      axi_ar_ready,
    input logic                      axi_r_valid,
    input axi_r_t                    axi_r
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) start_in_reset: assume (!rst_ni);
  end

  logic [IssuePtrW-1:0] issue_ar;
  logic [7:0] run_issued[RUN_DEPTH];
  logic [RUN_DEPTH-1:0] run_ar_done, run_reuse;
  logic reuse, move_req;
  logic [LSU_INSN_W-1:0] move_entry;
  logic [LSU_INSN_W-1:0] reuse_entry;
  logic rob_write;
  logic [$clog2(ROB_DEPTH)-1:0] rob_write_index;
  logic [LSU_INSN_W-1:0] rob_write_entry;
  logic [GROUP_W-1:0] rob_write_data;
  logic axi_ar_valid, axi_r_ready, err_valid, idle;
  axi_ar_t axi_ar;
  logic [PADDR_W-1:0] err_addr;

  mvu_lsu_load_read #(
      .ROB_DEPTH  (ROB_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .MAX_BEATS  (MAX_BEATS),
      .BEAT_W     (8),
      .WRITE_SPANS(2)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_run_i      (issue_run),
      .issue_entry_i    (issue_entry),
      .issue_ring_i     (issue_ring),
      .issue_push_i     (issue_push),
      .issue_tail_i     (issue_tail),
      .issue_ar_o       (issue_ar),
      .run_push_index_i (run_push_index),
      .run_issued_o     (run_issued),
      .run_ar_done_o    (run_ar_done),
      .run_reuse_o      (run_reuse),
      .reuse_o          (reuse),
      .reuse_entry_o    (reuse_entry),
      .entry_live_i     (entry_live),
      .entry_older_i    (entry_older),
      .entry_moved_i    (entry_moved),
      .move_req_o       (move_req),
      .move_entry_o     (move_entry),
      .move_grant_i     (move_grant),
      .st_busy_i        (st_busy),
      .st_low_i         (st_low),
      .st_high_i        (st_high),
      .span_valid_i     (span_valid),
      .span_low_i       (span_low),
      .span_high_i      (span_high),
      .rob_write_o      (rob_write),
      .rob_write_index_o(rob_write_index),
      .rob_write_entry_o(rob_write_entry),
      .rob_write_data_o (rob_write_data),
      .rob_pop_i        (rob_pop),
      .axi_ar_valid_o   (axi_ar_valid),
      .axi_ar_ready_i   (axi_ar_ready),
      .axi_ar_o         (axi_ar),
      .axi_r_valid_i    (axi_r_valid),
      .axi_r_ready_o    (axi_r_ready),
      .axi_r_i          (axi_r),
      .err_valid_o      (err_valid),
      .err_addr_o       (err_addr),
      .idle_o           (idle)
  );

endmodule
