// Scoreboard with the verdict of its forwarding check brought out as a port
module seq_sb_verdict
  import mvu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_SLOTS-1:0] slot_valid_q_i,
    input logic [NUM_SLOTS-1:0] slot_older_q_i[NUM_SLOTS],
    input logic [NUM_SLOTS-1:0] slot_valid_d_i,
    input logic [NUM_SLOTS-1:0] slot_older_d_i[NUM_SLOTS],

    input logic                      alloc_valid_i,
    input logic     [    SLOT_W-1:0] alloc_slot_i,
    input logic     [NUM_GROUPS-1:0] alloc_rd_groups_i,
    input logic                      alloc_rd_hold_i,
    input logic     [NUM_GROUPS-1:0] alloc_wr_groups_i,
    input logic     [ NUM_SLOTS-1:0] complete_set_i,
    input logic     [ NUM_SLOTS-1:0] flush_set_i,
    input wr_done_t                  wr_done_i        [NUM_WP],
    input rd_done_t                  rd_done_i        [NUM_RQ],

    input logic    [NUM_RQ-1:0] rq_valid_i,
    input op_req_t              rq_i          [NUM_RQ],
    input logic    [NUM_RQ-1:0] vrf_rq_ready_i,

    output logic [NUM_RQ-1:0] check_rq_ready_o,
    output logic [NUM_RQ-1:0] check_vrf_rq_valid_o,
    output logic [NUM_RQ-1:0] check_vrf_rq_same_o,
    output logic              check_fail_o
);

  logic    [NUM_RQ-1:0] rq_ready;
  logic    [NUM_RQ-1:0] vrf_rq_valid;
  op_req_t              vrf_rq       [NUM_RQ];

  mvu_seq_sb u_sb (
      .rq_ready_o    (rq_ready),
      .vrf_rq_valid_o(vrf_rq_valid),
      .vrf_rq_o      (vrf_rq),
      .*
  );

  // The forwarded request is compared with its source rather than brought
  // out, because the two are one net and eqy would cut the design there
  always_comb begin
    for (int rq = 0; rq < NUM_RQ; rq++) check_vrf_rq_same_o[rq] = vrf_rq[rq] == rq_i[rq];
  end

  // A cycle fails when the forwarding check fires or one of the two checks it
  // rests on does (folded hazards match the slots, requests come from live slots)
  always_comb begin
    check_fail_o = (vrf_rq_valid & u_sb.forward_hazard) != '0 || u_sb.block_mismatch != '0;
    for (int rq = 0; rq < NUM_RQ; rq++) begin
      if (rq_valid_i[rq] && !slot_valid_q_i[rq_i[rq].slot]) check_fail_o = 1'b1;
    end
    check_fail_o = check_fail_o && rst_ni;
  end

  assign check_rq_ready_o = rq_ready;
  assign check_vrf_rq_valid_o = vrf_rq_valid;

endmodule
