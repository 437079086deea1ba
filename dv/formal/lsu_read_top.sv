// Proof harness of the load path's read side at a small size, every input free within the assumptions of its checker
module lsu_read_top
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 8,
    parameter int unsigned RUN_DEPTH = 4,
    parameter int unsigned ISSUE_DEPTH = 2,
    parameter int unsigned MAX_BEATS = 4,
    localparam int unsigned RunIdxW = $clog2(RUN_DEPTH),
    parameter int unsigned STORE_RUNS = 2,
    localparam int unsigned IssuePtrW = $clog2(ISSUE_DEPTH) + 1,
    localparam int unsigned PageW = PADDR_W - AXI_BOUNDARY_W,
    localparam int unsigned LineOffW = AXI_BOUNDARY_W - 5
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
    input logic     [STORE_RUNS-1:0] pend_valid,
    input logic     [STORE_RUNS-1:0] pend_cross,
    input logic     [LSU_INSN_W-1:0] pend_entry    [STORE_RUNS],
    input logic     [     PageW-1:0] pend_page     [STORE_RUNS],
    input logic     [  LineOffW-1:0] pend_first    [STORE_RUNS],
    input logic     [  LineOffW-1:0] pend_last     [STORE_RUNS],
    input logic     [AXI_MAX_WRITES-1:0] burst_valid,
    input logic     [AXI_MAX_WRITES-1:0] burst_done,
    input logic     [LSU_INSN_W-1:0] burst_entry   [AXI_MAX_WRITES],
    input logic     [     PageW-1:0] burst_page    [AXI_MAX_WRITES],
    input logic     [  LineOffW-1:0] burst_first   [AXI_MAX_WRITES],
    input logic     [  LineOffW-1:0] burst_last    [AXI_MAX_WRITES],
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
      .STORE_RUNS (STORE_RUNS)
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
      .pend_valid_i     (pend_valid),
      .pend_cross_i     (pend_cross),
      .pend_entry_i     (pend_entry),
      .pend_page_i      (pend_page),
      .pend_first_i     (pend_first),
      .pend_last_i      (pend_last),
      .burst_valid_i    (burst_valid),
      .burst_done_i     (burst_done),
      .burst_entry_i    (burst_entry),
      .burst_page_i     (burst_page),
      .burst_first_i    (burst_first),
      .burst_last_i     (burst_last),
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
