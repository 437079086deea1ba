// Proof harness of the store side: store data in order, registers zero but for one watched byte
module lsu_store_top
  import mvu_pkg::*;
#(
    parameter int unsigned RUN_DEPTH   = 4,
    parameter int unsigned ISSUE_DEPTH = 2,
    parameter int unsigned MAX_BEATS   = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input flush_t                     flush,
    input logic                       run_valid,
    input mem_txn_t                   run,
    input logic                       move_gate,
    input logic                       cpl_gate,
    input logic                       sd_rq_ready,
    input logic                       sd_opnd_gate,
    input logic     [MASK_STEP_W-1:0] sd_mask,
    input logic                       aw_ready,
    input logic                       w_ready,
    input logic                       b_valid,
    input logic     [            1:0] b_resp,
    input logic                       watch_pick,
    input logic     [    PADDR_W-1:0] watch_addr,
    input logic     [ VRF_BYTE_W-1:0] watch_byte,
    input logic     [            7:0] watch_data,
    input logic     [ ELEM_IDX_W-1:0] watch_elem,
    input logic                       watch_active
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) start_in_reset : assume (!rst_ni);
  end

  logic run_ready, move_req, cpl_req, sd_rq_valid, sd_opnd_ready;
  logic [SLOT_W-1:0] move_slot, cpl_slot;
  op_req_t sd_rq;
  opnd_t sd_opnd;
  logic sd_opnd_valid;
  logic aw_valid, w_valid, b_ready;
  axi_aw_t aw;
  axi_w_t w;
  axi_b_t b;
  logic [LSU_INSNS-1:0] st_valid;
  logic [PADDR_W-1:0] ld_none[LSU_INSNS];
  logic [ISSUE_DEPTH-1:0] pend_valid, pend_cross;
  logic [LSU_INSN_W-1:0] pend_entry[ISSUE_DEPTH];
  logic [PADDR_W-AXI_BOUNDARY_W-1:0] pend_page[ISSUE_DEPTH];
  logic [AXI_BOUNDARY_W-6:0] pend_first[ISSUE_DEPTH], pend_last[ISSUE_DEPTH];
  logic [AXI_MAX_WRITES-1:0] burst_valid, burst_done;
  logic [LSU_INSN_W-1:0] burst_entry[AXI_MAX_WRITES];
  logic [PADDR_W-AXI_BOUNDARY_W-1:0] burst_page[AXI_MAX_WRITES];
  logic [AXI_BOUNDARY_W-6:0] burst_first[AXI_MAX_WRITES], burst_last[AXI_MAX_WRITES];
  logic err_valid, idle;
  logic [PADDR_W-1:0] err_addr;
  logic move_grant, cpl_grant;

  always_comb begin
    for (int index = 0; index < LSU_INSNS; index++) ld_none[index] = '0;
  end

  assign move_grant = move_req && move_gate && !flush.valid;
  assign cpl_grant  = cpl_req && cpl_gate;
  always_comb begin
    b = '0;
    b.resp = b_resp;
  end

  mvu_lsu_store #(
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .MAX_BEATS  (MAX_BEATS)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (flush.valid),
      .flush_i        (flush),
      .run_valid_i    (run_valid),
      .run_ready_o    (run_ready),
      .run_i          (run),
      .ld_valid_i     ('0),
      .ld_busy_i      ('0),
      .ld_low_i       (ld_none),
      .ld_high_i      (ld_none),
      .st_valid_o     (st_valid),
      .pend_valid_o   (pend_valid),
      .pend_cross_o   (pend_cross),
      .pend_entry_o   (pend_entry),
      .pend_page_o    (pend_page),
      .pend_first_o   (pend_first),
      .pend_last_o    (pend_last),
      .burst_valid_o  (burst_valid),
      .burst_done_o   (burst_done),
      .burst_entry_o  (burst_entry),
      .burst_page_o   (burst_page),
      .burst_first_o  (burst_first),
      .burst_last_o   (burst_last),
      .move_req_o     (move_req),
      .move_slot_o    (move_slot),
      .move_grant_i   (move_grant),
      .cpl_req_o      (cpl_req),
      .cpl_slot_o     (cpl_slot),
      .cpl_grant_i    (cpl_grant),
      .sd_rq_valid_o  (sd_rq_valid),
      .sd_rq_ready_i  (sd_rq_ready),
      .sd_rq_o        (sd_rq),
      .sd_opnd_valid_i(sd_opnd_valid),
      .sd_opnd_ready_o(sd_opnd_ready),
      .sd_opnd_i      (sd_opnd),
      .axi_aw_valid_o (aw_valid),
      .axi_aw_ready_i (aw_ready),
      .axi_aw_o       (aw),
      .axi_w_valid_o  (w_valid),
      .axi_w_ready_i  (w_ready),
      .axi_w_o        (w),
      .axi_b_valid_i  (b_valid),
      .axi_b_ready_o  (b_ready),
      .axi_b_i        (b),
      .err_valid_o    (err_valid),
      .err_addr_o     (err_addr),
      .idle_o         (idle)
  );

  mvu_lsu_store_check u_store_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .run_valid_i   (run_valid),
      .run_ready_o   (run_ready),
      .run_i         (run),
      .move_req_o    (move_req),
      .move_slot_o   (move_slot),
      .move_grant_i  (move_grant),
      .cpl_req_o     (cpl_req),
      .cpl_slot_o    (cpl_slot),
      .cpl_grant_i   (cpl_grant),
      .axi_aw_valid_o(aw_valid),
      .axi_aw_ready_i(aw_ready),
      .axi_aw_o      (aw),
      .axi_w_valid_o (w_valid),
      .axi_w_ready_i (w_ready),
      .axi_w_o       (w),
      .axi_b_valid_i (b_valid),
      .axi_b_ready_o (b_ready),
      .axi_b_i       (b),
      .err_valid_o   (err_valid),
      .err_addr_o    (err_addr),
      .watch_pick_i  (watch_pick),
      .watch_addr_i  (watch_addr),
      .watch_byte_i  (watch_byte),
      .watch_data_i  (watch_data),
      .watch_elem_i  (watch_elem),
      .watch_active_i(watch_active)
  );

  // Watched byte fixed for the whole trace
  logic [PADDR_W-1:0] watch_addr_q;
  logic [VRF_BYTE_W-1:0] watch_byte_q;
  logic [7:0] watch_data_q;
  logic [ELEM_IDX_W-1:0] watch_elem_q;
  logic watch_active_q;
  logic watch_same;

  always_ff @(posedge clk_i) begin
    watch_addr_q   <= watch_addr;
    watch_byte_q   <= watch_byte;
    watch_data_q   <= watch_data;
    watch_elem_q   <= watch_elem;
    watch_active_q <= watch_active;
  end

  assign watch_same = watch_addr == watch_addr_q && watch_byte == watch_byte_q &&
      watch_data == watch_data_q && watch_elem == watch_elem_q && watch_active == watch_active_q;

  always_comb begin
    if (started_q) begin
      watch_fixed : assume (watch_same);
    end
    watch_nonzero : assume (watch_data != '0 && watch_addr[PADDR_W-1:13] == '0);
  end

  // Runs are held until taken unless their store is flushed, and stay small,
  // in an 8 KiB space and inside the register group they name. The checker
  // keeps segment runs inside the groups of their fields.
  logic held_q;
  mem_txn_t held_run_q;
  logic [VRF_BYTE_W:0] run_end, vreg_base;
  logic run_fits;

  assign run_end = {1'b0, run.vrf_byte} + (VRF_BYTE_W + 1)'(run.nbytes);
  assign vreg_base = (VRF_BYTE_W + 1)'({run.vreg, 6'b0});
  assign run_fits = run.store && run.nbytes <= TXN_BYTES_W'(64) &&
      run.addr[PADDR_W-1:13] == '0 && run.addr[12:0] + 14'(run.nbytes) <= 14'(1 << 13) &&
      (run.seg || ({1'b0, run.vrf_byte} >= vreg_base &&
                   run_end <= vreg_base + (VRF_BYTE_W + 1)'(512) &&
                   run_end <= (VRF_BYTE_W + 1)'(NUM_GROUPS * GROUP_BYTES)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= run_valid && !run_ready;
    end
  end

  always_ff @(posedge clk_i) held_run_q <= run;

  always_comb begin
    if (rst_ni && run_valid) begin
      run_shape : assume (run_fits);
      run_not_flushed : assume (!(flush.valid && flush.slots[run.slot]));
    end
    if (rst_ni && held_q && !(flush.valid && flush.slots[held_run_q.slot])) begin
      run_held : assume (run_valid && run == held_run_q);
    end
  end

  // Register file: store data comes back in request order, two at most
  // held, zero except for the watched byte. Mask bits are free but for the
  // watched element's.
  localparam int unsigned OpndHeld = 2;
  logic [CTX_W-1:0] opnd_ctx_q[OpndHeld];
  logic [SLOT_W-1:0] opnd_slot_q[OpndHeld];
  logic [GROUP_IDX_W-1:0] opnd_group_q[OpndHeld];
  logic [ELEM_IDX_W-1:0] opnd_base_q[OpndHeld];
  logic [ELEM_IDX_W-1:0] watch_step;

  assign watch_step = watch_elem - opnd_base_q[0];
  logic [1:0] opnd_count_q;
  logic opnd_push, opnd_pop;

  assign opnd_push = sd_rq_valid && sd_rq_ready;
  assign opnd_pop = sd_opnd_valid && sd_opnd_ready;
  assign sd_opnd_valid = opnd_count_q != '0 && sd_opnd_gate;

  always_comb begin
    sd_opnd = '0;
    sd_opnd.slot = opnd_slot_q[0];
    sd_opnd.ctx = opnd_ctx_q[0];
    sd_opnd.mask = sd_mask;
    if (watch_elem >= opnd_base_q[0] && watch_step < ELEM_IDX_W'(MASK_STEP_W)) begin
      sd_opnd.mask[watch_step[$clog2(MASK_STEP_W)-1:0]] = watch_active;
    end
    if (opnd_group_q[0] == watch_byte[VRF_BYTE_W-1:5]) sd_opnd.a[8*watch_byte[4:0]+:8] = watch_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_count_q <= '0;
      for (int index = 0; index < OpndHeld; index++) begin
        opnd_ctx_q[index]   <= '0;
        opnd_slot_q[index]  <= '0;
        opnd_group_q[index] <= '0;
        opnd_base_q[index]  <= '0;
      end
    end else begin
      if (opnd_pop) begin
        opnd_ctx_q[0]   <= opnd_ctx_q[1];
        opnd_slot_q[0]  <= opnd_slot_q[1];
        opnd_group_q[0] <= opnd_group_q[1];
        opnd_base_q[0]  <= opnd_base_q[1];
      end
      if (opnd_push) begin
        opnd_ctx_q[1'(opnd_count_q-2'(opnd_pop))]   <= sd_rq.ctx;
        opnd_slot_q[1'(opnd_count_q-2'(opnd_pop))]  <= sd_rq.slot;
        opnd_group_q[1'(opnd_count_q-2'(opnd_pop))] <= sd_rq.a.group;
        opnd_base_q[1'(opnd_count_q-2'(opnd_pop))]  <= sd_rq.mask_base;
      end
      opnd_count_q <= opnd_count_q + 2'(opnd_push) - 2'(opnd_pop);
    end
  end

  always_comb begin
    if (rst_ni && sd_rq_ready) begin
      opnd_room : assume (opnd_count_q < 2'(OpndHeld) && !(flush.valid && flush.slots[sd_rq.slot]));
    end
  end

endmodule
