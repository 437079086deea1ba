// Proof harness of mvu_seq, every input free within the assumptions of its checker
module seq_top
  import mvu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic disp_valid,
    input uop_t disp_uop,
    input logic retire_valid,
    input logic [SLOT_W-1:0] retire_slot,
    input logic kill,
    input logic [NUM_UNITS-1:0] unit_disp_ready,
    input logic [NUM_RQ-1:0] rq_valid,
    input op_req_t rq[NUM_RQ],
    input logic [NUM_RQ-1:0] vrf_rq_ready,
    input wr_done_t wr_done[NUM_WP],
    input rd_done_t rd_done[NUM_RQ],
    input logic [NUM_WP-1:0] cpl_valid,
    input cpl_t cpl[NUM_WP],
    input logic prepass_valid,
    input prepass_t prepass,
    input logic moved_valid,
    input logic [SLOT_W-1:0] moved_slot
);


  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) start_in_reset: assume (!rst_ni);
  end

  logic disp_ready;
  logic [SLOT_W-1:0] disp_slot;
  slot_info_t slot_info[NUM_SLOTS];
  commit_ptr_t commit_ptr;
  flush_t flush;
  logic [NUM_UNITS-1:0] unit_disp_valid;
  disp_t unit_disp;
  logic [NUM_RQ-1:0] rq_ready;
  logic [NUM_RQ-1:0] vrf_rq_valid;
  op_req_t vrf_rq[NUM_RQ];
  logic [NUM_SLOTS-1:0] slot_older[NUM_SLOTS];
  logic mem_idle;

  mvu_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .disp_valid_i     (disp_valid),
      .disp_ready_o     (disp_ready),
      .disp_uop_i       (disp_uop),
      .disp_slot_o      (disp_slot),
      .slot_info_o      (slot_info),
      .commit_ptr_o     (commit_ptr),
      .retire_valid_i   (retire_valid),
      .retire_slot_i    (retire_slot),
      .kill_i           (kill),
      .flush_o          (flush),
      .unit_disp_valid_o(unit_disp_valid),
      .unit_disp_ready_i(unit_disp_ready),
      .unit_disp_o      (unit_disp),
      .rq_valid_i       (rq_valid),
      .rq_ready_o       (rq_ready),
      .rq_i             (rq),
      .vrf_rq_valid_o   (vrf_rq_valid),
      .vrf_rq_ready_i   (vrf_rq_ready),
      .vrf_rq_o         (vrf_rq),
      .slot_older_o     (slot_older),
      .wr_done_i        (wr_done),
      .rd_done_i        (rd_done),
      .cpl_valid_i      (cpl_valid),
      .cpl_i            (cpl),
      .prepass_valid_i  (prepass_valid),
      .prepass_i        (prepass),
      .moved_valid_i    (moved_valid),
      .moved_slot_i     (moved_slot),
      .mem_idle_o       (mem_idle)
  );

endmodule
