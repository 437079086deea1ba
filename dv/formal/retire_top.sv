// Proof harness of mvu_issue_retire, every input free within the assumptions of its checker
module retire_top
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        push,
    input rt_entry_t   push_entry,
    input slot_info_t  slot_info   [NUM_SLOTS],
    input commit_ptr_t commit_ptr,
    input logic        kill,
    input logic        kill_done,
    input logic        resp_ready
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) start_in_reset: assume (!rst_ni);
  end

  logic full, full_next, empty, resp_valid, retire_valid, arch_vxsat, fault_seen;
  resp_t resp;
  logic [SLOT_W-1:0] retire_slot;
  csr_state_t arch_csr;

  mvu_issue_retire u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_entry_i  (push_entry),
      .full_o        (full),
      .full_next_o   (full_next),
      .empty_o       (empty),
      .slot_info_i   (slot_info),
      .commit_ptr_i  (commit_ptr),
      .kill_i        (kill),
      .kill_done_i   (kill_done),
      .resp_valid_o  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_o        (resp),
      .retire_valid_o(retire_valid),
      .retire_slot_o (retire_slot),
      .arch_csr_o    (arch_csr),
      .arch_vxsat_o  (arch_vxsat),
      .fault_seen_o  (fault_seen)
  );

endmodule
