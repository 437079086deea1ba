// Matera-VPU top level. Instructions come from the core after scalar commit,
// are decoded in mvu_issue, tracked and dispatched by mvu_seq, read and write
// their operands through mvu_vrf and execute in the functional units. Memory
// instructions run their translation pre-pass in mvu_lsu_addr and move data
// over AXI in mvu_lsu_data.
`include "mvu_assert.svh"

module mvu_top
  import mvu_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Issue port
  input  logic                  issue_valid_i,
  output logic                  issue_ready_o,
  input  issue_req_t            issue_i,

  // Kill
  input  logic                  kill_i,
  output logic                  kill_done_o,

  // Response port
  output logic                  resp_valid_o,
  input  logic                  resp_ready_i,
  output resp_t                 resp_o,

  // Translation port
  output logic                  tlb_req_valid_o,
  input  logic                  tlb_req_ready_i,
  output tlb_req_t              tlb_req_o,
  input  logic                  tlb_rsp_valid_i,
  input  tlb_rsp_t              tlb_rsp_i,

  // AXI4 master
  output logic                  axi_ar_valid_o,
  input  logic                  axi_ar_ready_i,
  output axi_ar_t               axi_ar_o,
  input  logic                  axi_r_valid_i,
  output logic                  axi_r_ready_o,
  input  axi_r_t                axi_r_i,
  output logic                  axi_aw_valid_o,
  input  logic                  axi_aw_ready_i,
  output axi_aw_t               axi_aw_o,
  output logic                  axi_w_valid_o,
  input  logic                  axi_w_ready_i,
  output axi_w_t                axi_w_o,
  input  logic                  axi_b_valid_i,
  output logic                  axi_b_ready_o,
  input  axi_b_t                axi_b_i,

  // Bus error interrupt
  output logic                  bus_err_irq_o,
  output logic [PADDR_W-1:0]    bus_err_addr_o,
  input  logic                  bus_err_clear_i,

  // Memory idle, for the core's fences and scalar accesses
  output logic                  idle_o
);

  // Issue to sequencer
  logic        disp_valid;
  logic        disp_ready;
  uop_t        disp_uop;
  logic [SLOT_W-1:0] disp_slot;
  slot_info_t  slot_info[NUM_SLOTS];
  commit_ptr_t commit_ptr;
  logic        retire_valid;
  logic [SLOT_W-1:0] retire_slot;
  flush_t      flush;
  logic        issue_mem_idle;
  logic        seq_mem_idle;

  // Sequencer to units
  logic [NUM_UNITS-1:0] unit_disp_valid;
  logic [NUM_UNITS-1:0] unit_disp_ready;
  disp_t       unit_disp;

  // Operand requests, unit side and register file side
  logic [NUM_RQ-1:0] rq_valid;
  logic [NUM_RQ-1:0] rq_ready;
  op_req_t     rq[NUM_RQ];
  logic [NUM_RQ-1:0] vrf_rq_valid;
  logic [NUM_RQ-1:0] vrf_rq_ready;
  op_req_t     vrf_rq[NUM_RQ];
  logic [NUM_SLOTS-1:0] slot_older[NUM_SLOTS];

  // Operands
  logic [NUM_RQ-1:0] opnd_valid;
  logic [NUM_RQ-1:0] opnd_ready;
  opnd_t       opnd[NUM_RQ];

  // Writes and their reports
  logic [NUM_WP-1:0] wr_valid;
  logic [NUM_WP-1:0] wr_ready;
  wr_req_t     wr[NUM_WP];
  wr_done_t    wr_done[NUM_WP];
  rd_done_t    rd_done[NUM_RQ];

  // Completions
  logic [NUM_WP-1:0] cpl_valid;
  cpl_t        cpl[NUM_WP];

  // Memory path
  logic        prepass_valid;
  prepass_t    prepass;
  logic        moved_valid;
  logic [SLOT_W-1:0] moved_slot;
  logic        txn_valid;
  logic        txn_ready;
  mem_txn_t    txn;
  logic        lsu_kill_busy;
  logic        lsu_addr_idle;
  logic        lsu_data_idle;

  mvu_issue u_issue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue_valid_i  (issue_valid_i),
    .issue_ready_o  (issue_ready_o),
    .issue_i        (issue_i),
    .kill_i         (kill_i),
    .kill_done_o    (kill_done_o),
    .resp_valid_o   (resp_valid_o),
    .resp_ready_i   (resp_ready_i),
    .resp_o         (resp_o),
    .disp_valid_o   (disp_valid),
    .disp_ready_i   (disp_ready),
    .disp_uop_o     (disp_uop),
    .disp_slot_i    (disp_slot),
    .slot_info_i    (slot_info),
    .commit_ptr_i   (commit_ptr),
    .retire_valid_o (retire_valid),
    .retire_slot_o  (retire_slot),
    .lsu_kill_busy_i(lsu_kill_busy),
    .mem_idle_o     (issue_mem_idle)
  );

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
    .kill_i           (kill_i),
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
    .mem_idle_o       (seq_mem_idle)
  );

  mvu_vrf u_vrf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .slot_older_i(slot_older),
    .rq_valid_i  (vrf_rq_valid),
    .rq_ready_o  (vrf_rq_ready),
    .rq_i        (vrf_rq),
    .opnd_valid_o(opnd_valid),
    .opnd_ready_i(opnd_ready),
    .opnd_o      (opnd),
    .wr_valid_i  (wr_valid),
    .wr_ready_o  (wr_ready),
    .wr_i        (wr),
    .wr_done_o   (wr_done),
    .rd_done_o   (rd_done)
  );

  mvu_ialu u_ialu (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(unit_disp_valid[UNIT_IALU]),
    .disp_ready_o(unit_disp_ready[UNIT_IALU]),
    .disp_i      (unit_disp),
    .rq_valid_o  (rq_valid[RQ_IALU]),
    .rq_ready_i  (rq_ready[RQ_IALU]),
    .rq_o        (rq[RQ_IALU]),
    .opnd_valid_i(opnd_valid[RQ_IALU]),
    .opnd_ready_o(opnd_ready[RQ_IALU]),
    .opnd_i      (opnd[RQ_IALU]),
    .wr_valid_o  (wr_valid[WP_IALU]),
    .wr_ready_i  (wr_ready[WP_IALU]),
    .wr_o        (wr[WP_IALU]),
    .cpl_valid_o (cpl_valid[WP_IALU]),
    .cpl_o       (cpl[WP_IALU])
  );

  mvu_fma u_fma (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(unit_disp_valid[UNIT_FMA]),
    .disp_ready_o(unit_disp_ready[UNIT_FMA]),
    .disp_i      (unit_disp),
    .rq_valid_o  (rq_valid[RQ_FMA]),
    .rq_ready_i  (rq_ready[RQ_FMA]),
    .rq_o        (rq[RQ_FMA]),
    .opnd_valid_i(opnd_valid[RQ_FMA]),
    .opnd_ready_o(opnd_ready[RQ_FMA]),
    .opnd_i      (opnd[RQ_FMA]),
    .wr_valid_o  (wr_valid[WP_FMA]),
    .wr_ready_i  (wr_ready[WP_FMA]),
    .wr_o        (wr[WP_FMA]),
    .cpl_valid_o (cpl_valid[WP_FMA]),
    .cpl_o       (cpl[WP_FMA])
  );

  mvu_imul u_imul (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(unit_disp_valid[UNIT_IMUL]),
    .disp_ready_o(unit_disp_ready[UNIT_IMUL]),
    .disp_i      (unit_disp),
    .rq_valid_o  (rq_valid[RQ_IMUL]),
    .rq_ready_i  (rq_ready[RQ_IMUL]),
    .rq_o        (rq[RQ_IMUL]),
    .opnd_valid_i(opnd_valid[RQ_IMUL]),
    .opnd_ready_o(opnd_ready[RQ_IMUL]),
    .opnd_i      (opnd[RQ_IMUL]),
    .wr_valid_o  (wr_valid[WP_IMUL]),
    .wr_ready_i  (wr_ready[WP_IMUL]),
    .wr_o        (wr[WP_IMUL]),
    .cpl_valid_o (cpl_valid[WP_IMUL]),
    .cpl_o       (cpl[WP_IMUL])
  );

  mvu_fdiv u_fdiv (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(unit_disp_valid[UNIT_FDIV]),
    .disp_ready_o(unit_disp_ready[UNIT_FDIV]),
    .disp_i      (unit_disp),
    .rq_valid_o  (rq_valid[RQ_FDIV]),
    .rq_ready_i  (rq_ready[RQ_FDIV]),
    .rq_o        (rq[RQ_FDIV]),
    .opnd_valid_i(opnd_valid[RQ_FDIV]),
    .opnd_ready_o(opnd_ready[RQ_FDIV]),
    .opnd_i      (opnd[RQ_FDIV]),
    .wr_valid_o  (wr_valid[WP_FDIV]),
    .wr_ready_i  (wr_ready[WP_FDIV]),
    .wr_o        (wr[WP_FDIV]),
    .cpl_valid_o (cpl_valid[WP_FDIV]),
    .cpl_o       (cpl[WP_FDIV])
  );

  mvu_perm u_perm (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(unit_disp_valid[UNIT_PERM]),
    .disp_ready_o(unit_disp_ready[UNIT_PERM]),
    .disp_i      (unit_disp),
    .rq_valid_o  (rq_valid[RQ_PERM]),
    .rq_ready_i  (rq_ready[RQ_PERM]),
    .rq_o        (rq[RQ_PERM]),
    .opnd_valid_i(opnd_valid[RQ_PERM]),
    .opnd_ready_o(opnd_ready[RQ_PERM]),
    .opnd_i      (opnd[RQ_PERM]),
    .wr_valid_o  (wr_valid[WP_PERM]),
    .wr_ready_i  (wr_ready[WP_PERM]),
    .wr_o        (wr[WP_PERM]),
    .cpl_valid_o (cpl_valid[WP_PERM]),
    .cpl_o       (cpl[WP_PERM])
  );

  mvu_lsu_addr u_lsu_addr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .disp_valid_i   (unit_disp_valid[UNIT_LSU]),
    .disp_ready_o   (unit_disp_ready[UNIT_LSU]),
    .disp_i         (unit_disp),
    .flush_i        (flush),
    .kill_busy_o    (lsu_kill_busy),
    .idle_o         (lsu_addr_idle),
    .tlb_req_valid_o(tlb_req_valid_o),
    .tlb_req_ready_i(tlb_req_ready_i),
    .tlb_req_o      (tlb_req_o),
    .tlb_rsp_valid_i(tlb_rsp_valid_i),
    .tlb_rsp_i      (tlb_rsp_i),
    .prepass_valid_o(prepass_valid),
    .prepass_o      (prepass),
    .px_rq_valid_o  (rq_valid[RQ_LPX]),
    .px_rq_ready_i  (rq_ready[RQ_LPX]),
    .px_rq_o        (rq[RQ_LPX]),
    .px_opnd_valid_i(opnd_valid[RQ_LPX]),
    .px_opnd_ready_o(opnd_ready[RQ_LPX]),
    .px_opnd_i      (opnd[RQ_LPX]),
    .dx_rq_valid_o  (rq_valid[RQ_LDX]),
    .dx_rq_ready_i  (rq_ready[RQ_LDX]),
    .dx_rq_o        (rq[RQ_LDX]),
    .dx_opnd_valid_i(opnd_valid[RQ_LDX]),
    .dx_opnd_ready_o(opnd_ready[RQ_LDX]),
    .dx_opnd_i      (opnd[RQ_LDX]),
    .txn_valid_o    (txn_valid),
    .txn_ready_i    (txn_ready),
    .txn_o          (txn)
  );

  // The data unit reports first moves from a register, so it holds them back
  // in the kill_i cycle as well as in the flush cycle after it
  mvu_lsu_data u_lsu_data (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .kill_i         (kill_i),
    .flush_i        (flush),
    .txn_valid_i    (txn_valid),
    .txn_ready_o    (txn_ready),
    .txn_i          (txn),
    .moved_valid_o  (moved_valid),
    .moved_slot_o   (moved_slot),
    .lw_rq_valid_o  (rq_valid[RQ_LDW]),
    .lw_rq_ready_i  (rq_ready[RQ_LDW]),
    .lw_rq_o        (rq[RQ_LDW]),
    .lw_opnd_valid_i(opnd_valid[RQ_LDW]),
    .lw_opnd_ready_o(opnd_ready[RQ_LDW]),
    .lw_opnd_i      (opnd[RQ_LDW]),
    .sd_rq_valid_o  (rq_valid[RQ_STD]),
    .sd_rq_ready_i  (rq_ready[RQ_STD]),
    .sd_rq_o        (rq[RQ_STD]),
    .sd_opnd_valid_i(opnd_valid[RQ_STD]),
    .sd_opnd_ready_o(opnd_ready[RQ_STD]),
    .sd_opnd_i      (opnd[RQ_STD]),
    .wr_valid_o     (wr_valid[WP_LSD]),
    .wr_ready_i     (wr_ready[WP_LSD]),
    .wr_o           (wr[WP_LSD]),
    .cpl_valid_o    (cpl_valid[WP_LSD]),
    .cpl_o          (cpl[WP_LSD]),
    .axi_ar_valid_o (axi_ar_valid_o),
    .axi_ar_ready_i (axi_ar_ready_i),
    .axi_ar_o       (axi_ar_o),
    .axi_r_valid_i  (axi_r_valid_i),
    .axi_r_ready_o  (axi_r_ready_o),
    .axi_r_i        (axi_r_i),
    .axi_aw_valid_o (axi_aw_valid_o),
    .axi_aw_ready_i (axi_aw_ready_i),
    .axi_aw_o       (axi_aw_o),
    .axi_w_valid_o  (axi_w_valid_o),
    .axi_w_ready_i  (axi_w_ready_i),
    .axi_w_o        (axi_w_o),
    .axi_b_valid_i  (axi_b_valid_i),
    .axi_b_ready_o  (axi_b_ready_o),
    .axi_b_i        (axi_b_i),
    .bus_err_irq_o  (bus_err_irq_o),
    .bus_err_addr_o (bus_err_addr_o),
    .bus_err_clear_i(bus_err_clear_i),
    .idle_o         (lsu_data_idle)
  );

  assign idle_o = issue_mem_idle && seq_mem_idle && lsu_addr_idle && lsu_data_idle;

endmodule
