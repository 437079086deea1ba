// Data unit of the load-store path and the block's AXI4 master. Physical runs
// from mvu_lsu_addr go to the load side or the store side, which keep up to
// four instructions each in flight and order themselves against each other by
// physical byte range. We also report first moves a cycle ahead of their grant,
// pick one completion per cycle and keep the bus error interrupt.
`include "mvu_assert.svh"

module mvu_lsu_data
  import mvu_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 64,
    // A load run stays in the run ring until its data is merged, and in the
    // issue ring until its bursts are asked.
    parameter int unsigned RUN_DEPTH = 32,
    parameter int unsigned ISSUE_DEPTH = 8,
    // Ranges awaiting write permission
    parameter int unsigned PERM_DEPTH = 8,
    // A store run leaves once its beats are assembled, so the store side needs
    // fewer runs than the load side. Its issue ring lets the bursts run ahead
    // of the data reads.
    parameter int unsigned STORE_RUN_DEPTH = 16,
    parameter int unsigned STORE_ISSUE_DEPTH = 8,
    parameter int unsigned MAX_READ_BEATS = 16,
    parameter int unsigned MAX_WRITE_BEATS = 16
) (
    input logic   clk_i,
    // The load and store sides gate their readies with the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Kill, ahead of the flush
    input logic   kill_i,
    input flush_t flush_i,

    // Runs from the address unit
    input  logic     txn_valid_i,
    output logic     txn_ready_o,
    input  mem_txn_t txn_i,

    // First irreversible slot move
    output logic              moved_valid_o,
    output logic [SLOT_W-1:0] moved_slot_o,

    // Load write permission
    output logic    lw_rq_valid_o,
    input  logic    lw_rq_ready_i,
    output op_req_t lw_rq_o,
    input  logic    lw_opnd_valid_i,
    output logic    lw_opnd_ready_o,
    // Operand fields that neither side reads are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t   lw_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Store data reads
    output logic    sd_rq_valid_o,
    input  logic    sd_rq_ready_i,
    output op_req_t sd_rq_o,
    input  logic    sd_opnd_valid_i,
    output logic    sd_opnd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  opnd_t   sd_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register file write and completion
    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_req_t wr_o,
    output logic    cpl_valid_o,
    output cpl_t    cpl_o,

    // AXI4 master
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ar_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,
    output logic    axi_aw_valid_o,
    input  logic    axi_aw_ready_i,
    output axi_aw_t axi_aw_o,
    output logic    axi_w_valid_o,
    input  logic    axi_w_ready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_b_valid_i,
    output logic    axi_b_ready_o,
    input  axi_b_t  axi_b_i,

    // Bus error interrupt
    output logic               bus_err_irq_o,
    output logic [PADDR_W-1:0] bus_err_addr_o,
    input  logic               bus_err_clear_i,

    output logic idle_o
);

  localparam int unsigned PageW = PADDR_W - AXI_BOUNDARY_W;
  localparam int unsigned LineOffW = AXI_BOUNDARY_W - 5;

  // Intake. A run of a slot flushed in this cycle is taken and dropped.
  logic run_valid, run_ready, run_drop, run_held;
  mem_txn_t run;
  logic load_run_valid, load_run_ready;
  logic store_run_valid, store_run_ready;

  mvu_lsu_data_skid #(
      .data_t(mem_txn_t)
  ) u_run_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (txn_valid_i),
      .in_ready_o (txn_ready_o),
      .in_data_i  (txn_i),
      .out_valid_o(run_valid),
      .out_ready_i(run_ready),
      .out_data_o (run),
      .drop_i     (run_drop),
      .full_o     (run_held)
  );

  assign run_drop = run_valid && flush_i.valid && flush_i.slots[run.slot];
  assign load_run_valid = run_valid && !run_drop && !run.store;
  assign store_run_valid = run_valid && !run_drop && run.store;
  assign run_ready = run.store ? store_run_ready : load_run_ready;

  // Skid payloads keep only the fields the two sides read because the unit is
  // synthesized with its hierarchy kept, where unused skid bits would stay.
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [CTX_W-1:0]       ctx;
    logic [MASK_STEP_W-1:0] mask;
  } perm_opnd_t;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [CTX_W-1:0]       ctx;
    logic [GROUP_W-1:0]     a;
    logic [MASK_STEP_W-1:0] mask;
  } data_opnd_t;

  logic lw_valid, lw_ready, lw_drop;
  perm_opnd_t lw_in, lw_held;
  opnd_t lw_opnd;
  logic sd_valid, sd_ready, sd_drop;
  data_opnd_t sd_in, sd_held;
  opnd_t sd_opnd;

  assign lw_in = '{slot: lw_opnd_i.slot, ctx: lw_opnd_i.ctx, mask: lw_opnd_i.mask};
  assign sd_in = '{slot: sd_opnd_i.slot, ctx: sd_opnd_i.ctx, a: sd_opnd_i.a, mask: sd_opnd_i.mask};

  /* verilator lint_off PINCONNECTEMPTY */
  mvu_lsu_data_skid #(
      .data_t(perm_opnd_t)
  ) u_lw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lw_opnd_valid_i),
      .in_ready_o (lw_opnd_ready_o),
      .in_data_i  (lw_in),
      .out_valid_o(lw_valid),
      .out_ready_i(lw_ready),
      .out_data_o (lw_held),
      .drop_i     (lw_drop),
      .full_o     ()
  );

  mvu_lsu_data_skid #(
      .data_t(data_opnd_t)
  ) u_sd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sd_opnd_valid_i),
      .in_ready_o (sd_opnd_ready_o),
      .in_data_i  (sd_in),
      .out_valid_o(sd_valid),
      .out_ready_i(sd_ready),
      .out_data_o (sd_held),
      .drop_i     (sd_drop),
      .full_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    lw_opnd = '0;
    lw_opnd.slot = lw_held.slot;
    lw_opnd.ctx = lw_held.ctx;
    lw_opnd.mask = lw_held.mask;
    sd_opnd = '0;
    sd_opnd.slot = sd_held.slot;
    sd_opnd.ctx = sd_held.ctx;
    sd_opnd.a = sd_held.a;
    sd_opnd.mask = sd_held.mask;
  end

  // Drop operands of flushed slots
  assign lw_drop = lw_valid && flush_i.valid && flush_i.slots[lw_held.slot];
  assign sd_drop = sd_valid && flush_i.valid && flush_i.slots[sd_held.slot];

  // Cross ordering views
  logic [LSU_INSNS-1:0] load_valid, load_busy, store_valid;
  logic [PADDR_W-1:0] load_low[LSU_INSNS], load_high[LSU_INSNS];
  logic [STORE_ISSUE_DEPTH-1:0] pend_valid, pend_cross;
  logic [LSU_INSN_W-1:0] pend_entry[STORE_ISSUE_DEPTH];
  logic [PageW-1:0] pend_page[STORE_ISSUE_DEPTH];
  logic [LineOffW-1:0] pend_first[STORE_ISSUE_DEPTH], pend_last[STORE_ISSUE_DEPTH];
  logic [AXI_MAX_WRITES-1:0] burst_valid, burst_done;
  logic [LSU_INSN_W-1:0] burst_entry[AXI_MAX_WRITES];
  logic [PageW-1:0] burst_page[AXI_MAX_WRITES];
  logic [LineOffW-1:0] burst_first[AXI_MAX_WRITES], burst_last[AXI_MAX_WRITES];

  logic load_move_req, load_move_grant, store_move_req, store_move_grant;
  logic [SLOT_W-1:0] load_move_slot, store_move_slot;
  logic load_cpl_req, load_cpl_grant, store_cpl_req, store_cpl_grant;
  logic [SLOT_W-1:0] load_cpl_slot, store_cpl_slot;
  logic load_err, store_err;
  logic [PADDR_W-1:0] load_err_addr, store_err_addr;
  logic load_idle, store_idle;

  mvu_lsu_load #(
      .ROB_DEPTH  (ROB_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH),
      .ISSUE_DEPTH(ISSUE_DEPTH),
      .PERM_DEPTH (PERM_DEPTH),
      .MAX_BEATS  (MAX_READ_BEATS),
      .STORE_RUNS (STORE_ISSUE_DEPTH)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (flush_i.valid),
      .flush_i        (flush_i),
      .run_valid_i    (load_run_valid),
      .run_ready_o    (load_run_ready),
      .run_i          (run),
      .st_valid_i     (store_valid),
      .pend_valid_i   (pend_valid),
      .pend_cross_i   (pend_cross),
      .pend_entry_i   (pend_entry),
      .pend_page_i    (pend_page),
      .pend_first_i   (pend_first),
      .pend_last_i    (pend_last),
      .burst_valid_i  (burst_valid),
      .burst_done_i   (burst_done),
      .burst_entry_i  (burst_entry),
      .burst_page_i   (burst_page),
      .burst_first_i  (burst_first),
      .burst_last_i   (burst_last),
      .ld_valid_o     (load_valid),
      .ld_busy_o      (load_busy),
      .ld_low_o       (load_low),
      .ld_high_o      (load_high),
      .move_req_o     (load_move_req),
      .move_slot_o    (load_move_slot),
      .move_grant_i   (load_move_grant),
      .cpl_req_o      (load_cpl_req),
      .cpl_slot_o     (load_cpl_slot),
      .cpl_grant_i    (load_cpl_grant),
      .lw_rq_valid_o  (lw_rq_valid_o),
      .lw_rq_ready_i  (lw_rq_ready_i),
      .lw_rq_o        (lw_rq_o),
      .lw_opnd_valid_i(lw_valid && !lw_drop),
      .lw_opnd_ready_o(lw_ready),
      .lw_opnd_i      (lw_opnd),
      .wr_valid_o     (wr_valid_o),
      .wr_ready_i     (wr_ready_i),
      .wr_o           (wr_o),
      .axi_ar_valid_o (axi_ar_valid_o),
      .axi_ar_ready_i (axi_ar_ready_i),
      .axi_ar_o       (axi_ar_o),
      .axi_r_valid_i  (axi_r_valid_i),
      .axi_r_ready_o  (axi_r_ready_o),
      .axi_r_i        (axi_r_i),
      .err_valid_o    (load_err),
      .err_addr_o     (load_err_addr),
      .idle_o         (load_idle)
  );

  mvu_lsu_store #(
      .RUN_DEPTH  (STORE_RUN_DEPTH),
      .ISSUE_DEPTH(STORE_ISSUE_DEPTH),
      .MAX_BEATS  (MAX_WRITE_BEATS)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (flush_i.valid),
      .flush_i        (flush_i),
      .run_valid_i    (store_run_valid),
      .run_ready_o    (store_run_ready),
      .run_i          (run),
      .ld_valid_i     (load_valid),
      .ld_busy_i      (load_busy),
      .ld_low_i       (load_low),
      .ld_high_i      (load_high),
      .st_valid_o     (store_valid),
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
      .move_req_o     (store_move_req),
      .move_slot_o    (store_move_slot),
      .move_grant_i   (store_move_grant),
      .cpl_req_o      (store_cpl_req),
      .cpl_slot_o     (store_cpl_slot),
      .cpl_grant_i    (store_cpl_grant),
      .sd_rq_valid_o  (sd_rq_valid_o),
      .sd_rq_ready_i  (sd_rq_ready_i),
      .sd_rq_o        (sd_rq_o),
      .sd_opnd_valid_i(sd_valid && !sd_drop),
      .sd_opnd_ready_o(sd_ready),
      .sd_opnd_i      (sd_opnd),
      .axi_aw_valid_o (axi_aw_valid_o),
      .axi_aw_ready_i (axi_aw_ready_i),
      .axi_aw_o       (axi_aw_o),
      .axi_w_valid_o  (axi_w_valid_o),
      .axi_w_ready_i  (axi_w_ready_i),
      .axi_w_o        (axi_w_o),
      .axi_b_valid_i  (axi_b_valid_i),
      .axi_b_ready_o  (axi_b_ready_o),
      .axi_b_i        (axi_b_i),
      .err_valid_o    (store_err),
      .err_addr_o     (store_err_addr),
      .idle_o         (store_idle)
  );

  // First moves. Each side reports its first move from a register a cycle ahead
  // of the grant, so the sequencer counts the slot as moved in the cycle the
  // burst is granted. No report goes out in the kill_i cycle, because the flush
  // after it counts only the reports up to that cycle, nor in the flush cycle.
  logic report_hold, report_load, report_store;
  logic load_told_q, store_told_q;
  logic [SLOT_W-1:0] load_told_slot_q, store_told_slot_q;
  logic moved_valid_q;
  logic [SLOT_W-1:0] moved_slot_q;

  assign report_hold = kill_i || flush_i.valid;
  assign report_load = load_move_req && !load_told_q && !report_hold;
  assign report_store = store_move_req && !store_told_q && !report_load && !report_hold;

  // Flush cycle holds first moves
  assign load_move_grant = load_move_req && load_told_q && load_told_slot_q == load_move_slot &&
      !flush_i.valid;
  assign store_move_grant = store_move_req && store_told_q &&
      store_told_slot_q == store_move_slot && !flush_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_told_q <= 1'b0;
      load_told_slot_q <= '0;
      store_told_q <= 1'b0;
      store_told_slot_q <= '0;
      moved_valid_q <= 1'b0;
      moved_slot_q <= '0;
    end else begin
      if (report_load) begin
        load_told_q <= 1'b1;
        load_told_slot_q <= load_move_slot;
      end else if (load_move_grant) begin
        load_told_q <= 1'b0;
      end
      if (report_store) begin
        store_told_q <= 1'b1;
        store_told_slot_q <= store_move_slot;
      end else if (store_move_grant) begin
        store_told_q <= 1'b0;
      end
      moved_valid_q <= report_load || report_store;
      moved_slot_q  <= report_load ? load_move_slot : store_move_slot;
    end
  end

  assign moved_valid_o = moved_valid_q;
  assign moved_slot_o  = moved_slot_q;

  // Completions, loads first
  logic cpl_valid_q;
  cpl_t cpl_q;

  assign load_cpl_grant  = load_cpl_req;
  assign store_cpl_grant = store_cpl_req && !load_cpl_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      // No flags, no scalar result
      cpl_valid_q <= load_cpl_grant || store_cpl_grant;
      cpl_q <= '0;
      cpl_q.slot <= load_cpl_grant ? load_cpl_slot : store_cpl_slot;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // Bus error interrupt. The load side gives an error's address in the cycle
  // after the error, from its line RAM, so for that one cycle the address
  // is passed straight through and then kept.
  logic irq_q, load_addr_next_q;
  logic [PADDR_W-1:0] irq_addr_q;
  logic error;

  assign error = load_err || store_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
      irq_addr_q <= '0;
      load_addr_next_q <= 1'b0;
    end else begin
      load_addr_next_q <= 1'b0;
      if (error && (!irq_q || bus_err_clear_i)) begin
        irq_q <= 1'b1;
        irq_addr_q <= store_err_addr;
        load_addr_next_q <= load_err;
      end else begin
        if (bus_err_clear_i) begin
          irq_q <= 1'b0;
        end
        if (load_addr_next_q) begin
          irq_addr_q <= load_err_addr;
        end
      end
    end
  end

  assign bus_err_irq_o = irq_q;
  assign bus_err_addr_o = load_addr_next_q ? load_err_addr : irq_addr_q;
  assign idle_o = load_idle && store_idle && !cpl_valid_q && !run_held && !moved_valid_q;

  // Flushed runs may be withdrawn
  `MVU_ASSERT(
      TxnStable,
      txn_valid_i && !txn_ready_o && !(flush_i.valid && flush_i.slots[txn_i.slot]) |=> txn_valid_i && $stable
      (txn_i), clk_i, rst_ni)
  `MVU_ASSERT(NoReportAtFlush, moved_valid_o |-> !flush_i.valid, clk_i, rst_ni)
  `MVU_ASSERT(ToldMoveWaits, load_told_q && !load_move_grant |=> load_told_q, clk_i, rst_ni)
  `MVU_ASSERT(ToldStoreMoveWaits, store_told_q && !store_move_grant |=> store_told_q, clk_i, rst_ni)
  `MVU_ASSERT(ToldNeverFlushed, !(load_told_q && flush_i.valid && flush_i.slots[load_told_slot_q]),
              clk_i, rst_ni)
  `MVU_ASSERT(ToldStoreNeverFlushed,
              !(store_told_q && flush_i.valid && flush_i.slots[store_told_slot_q]), clk_i, rst_ni)
  `MVU_ASSERT(ToldSlotAsked, load_told_q && load_move_req |-> load_told_slot_q == load_move_slot,
              clk_i, rst_ni)
  `MVU_ASSERT(ToldStoreSlotAsked,
              store_told_q && store_move_req |-> store_told_slot_q == store_move_slot, clk_i,
              rst_ni)
  `MVU_ASSERT(KnownOutputs, !$isunknown({moved_valid_o, cpl_valid_o, axi_ar_valid_o,
                                         axi_aw_valid_o, axi_w_valid_o, wr_valid_o}), clk_i, rst_ni)

endmodule
