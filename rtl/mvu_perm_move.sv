// Data-move engine of the permutation unit for slides, gathers and compress.
// The stepper walks each instruction with one operand request per step and
// sends each operand to the datapath of its kind. Slides and vcompress share
// a two-stage path (pack network, then a rotating byte funnel), gathers read a
// per-lane copy of the source group, and every result leaves through one
// write stage in step order.
`include "mvu_assert.svh"

module mvu_perm_move
  import mvu_pkg::*;
  import mvu_perm_move_pkg::*;
(
  input logic clk_i,
  // Assertions sample the reset synchronously through disable iff
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Dispatch
  input  logic  disp_valid_i,
  output logic  disp_ready_o,
  input  disp_t disp_i,

  // Operand requests and operands
  output logic    rq_valid_o,
  input  logic    rq_ready_i,
  output op_req_t rq_o,
  input  logic    opnd_valid_i,
  output logic    opnd_ready_o,
  input  opnd_t   opnd_i,

  // Register file write
  output logic    wr_valid_o,
  input  logic    wr_ready_i,
  output wr_req_t wr_o,

  // Completion
  output logic cpl_valid_o,
  output cpl_t cpl_o,

  // Nothing held or outstanding
  output logic idle_o
);

  localparam int unsigned OutstandingW = 6;

  move_entry_t ring         [MOVE_ENTRIES];
  logic        head_ptr;
  logic        ring_empty;
  logic        backend_idle;
  logic        write_retire;
  logic        retire;

  mvu_perm_move_step u_step (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .disp_valid_i  (disp_valid_i),
    .disp_ready_o  (disp_ready_o),
    .disp_i        (disp_i),
    .rq_valid_o    (rq_valid_o),
    .rq_ready_i    (rq_ready_i),
    .rq_o          (rq_o),
    .ring_o        (ring),
    .head_ptr_o    (head_ptr),
    .ring_empty_o  (ring_empty),
    .backend_idle_i(backend_idle && wr_ready_i),
    .write_retire_i(write_retire),
    .retire_o      (retire)
  );

  // Operand routing. The funnel path takes an operand only while no gather
  // read is in flight, and a gather index group only while the funnel path is
  // empty, which keeps writes and completions in step order. Buffer fills
  // write no register and are always taken.

  move_entry_t                    opnd_entry;
  move_kind_e                     opnd_kind;
  logic                           opnd_pre;
  logic                           opnd_fire;
  logic                           funnel_take;
  logic                           fill_take;
  logic                           index_valid;
  logic                           index_done;
  logic        [OutstandingW-1:0] outstanding_q;

  logic                           w_free;
  logic                           read_valid;
  logic                           pack_valid;
  logic                           pack_advance;
  logic                           flush;

  assign opnd_entry = ring[opnd_i.ctx[CTX_ENTRY]];
  assign opnd_kind = move_kind_e'(opnd_i.ctx[CTX_KIND+:2]);
  assign opnd_pre = opnd_i.ctx[CTX_PRE];

  assign index_valid = opnd_valid_i && opnd_kind == MOVE_GATHER && !opnd_pre && !pack_valid &&
      !flush;

  always_comb begin
    if (opnd_kind != MOVE_GATHER) opnd_ready_o = (!pack_valid || pack_advance) && !read_valid;
    else if (opnd_pre) opnd_ready_o = 1'b1;
    else opnd_ready_o = index_done;
  end

  assign opnd_fire   = opnd_valid_i && opnd_ready_o;
  assign funnel_take = opnd_fire && opnd_kind != MOVE_GATHER;
  assign fill_take   = opnd_fire && opnd_kind == MOVE_GATHER && opnd_pre;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(rq_valid_o && rq_ready_i) -
          OutstandingW'(opnd_fire);
    end
  end

  // Datapaths

  logic                      funnel_load;
  logic                      funnel_write;
  logic                      funnel_final;
  wr_req_t                   funnel_wr;
  logic                      gather_load;
  logic                      gather_final;
  wr_req_t                   gather_wr;

  logic    [    GROUP_W-1:0] pack_data;
  logic    [  MOVE_BYTE_W:0] pack_count;
  logic    [MASK_STEP_W-1:0] pack_active;
  logic    [MOVE_STEP_W-1:0] pack_step;
  logic                      pack_entry_ptr;
  logic                      pack_slide;
  logic                      pack_pre;
  logic                      pack_fresh;
  logic                      pack_final;

  mvu_perm_move_pack u_pack (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take_i     (funnel_take),
    .opnd_i     (opnd_i),
    .entry_i    (opnd_entry),
    .ring_i     (ring),
    .advance_i  (pack_advance),
    .valid_o    (pack_valid),
    .data_o     (pack_data),
    .count_o    (pack_count),
    .active_o   (pack_active),
    .step_o     (pack_step),
    .entry_ptr_o(pack_entry_ptr),
    .slide_o    (pack_slide),
    .pre_o      (pack_pre),
    .fresh_o    (pack_fresh),
    .final_o    (pack_final)
  );

  mvu_perm_move_funnel u_funnel (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (pack_valid),
    .data_i     (pack_data),
    .count_i    (pack_count),
    .active_i   (pack_active),
    .step_i     (pack_step),
    .entry_ptr_i(pack_entry_ptr),
    .ring_i     (ring),
    .slide_i    (pack_slide),
    .pre_i      (pack_pre),
    .fresh_i    (pack_fresh),
    .final_i    (pack_final),
    .advance_o  (pack_advance),
    .w_free_i   (w_free),
    .load_o     (funnel_load),
    .write_o    (funnel_write),
    .final_o    (funnel_final),
    .wr_o       (funnel_wr),
    .flush_o    (flush)
  );

  mvu_perm_move_gather u_gather (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fill_take_i  (fill_take),
    .index_valid_i(index_valid),
    .index_done_o (index_done),
    .opnd_i       (opnd_i),
    .opnd_entry_i (opnd_entry),
    .ring_i       (ring),
    .read_valid_o (read_valid),
    .w_free_i     (w_free),
    .load_o       (gather_load),
    .final_o      (gather_final),
    .wr_o         (gather_wr)
  );

  // Write stage and completion

  logic                 w_valid_q;
  logic                 w_write_q;
  logic                 w_final_q;
  wr_req_t              w_req_q;
  logic                 w_drain;
  logic                 w_load;
  logic                 cpl_valid_q;
  logic    [SLOT_W-1:0] cpl_slot_q;

  // A group with no active element is still written with every enable off,
  // so the scoreboard sees it written before completion. A step that writes
  // nothing waits for wr_ready too, to decide a completion only in a cycle
  // where the write register can move.
  assign w_drain = w_valid_q && wr_ready_i;
  assign w_free  = !w_valid_q || w_drain;
  assign w_load  = funnel_load || gather_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_write_q <= 1'b0;
      w_final_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_load;
      w_write_q <= gather_load || funnel_write;
      w_final_q <= gather_load ? gather_final : funnel_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_req_q <= gather_load ? gather_wr : funnel_wr;
    end
  end

  assign wr_valid_o = w_valid_q && w_write_q;
  assign wr_o = w_req_q;

  assign write_retire = w_drain && w_final_q;
  assign backend_idle = (outstanding_q == '0) && !read_valid && !pack_valid && !flush && !w_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_slot_q  <= '0;
    end else begin
      cpl_valid_q <= retire;
      if (retire) cpl_slot_q <= ring[head_ptr].slot;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, default: '0};
  assign idle_o = ring_empty && !cpl_valid_q;

  // Unused operand fields
  logic unused_fields;
  assign unused_fields = ^{opnd_i.slot, opnd_i.c, opnd_i.ctx[CTX_W-1:CTX_USED]};

  // Checks

  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(OperandExpected, opnd_valid_i |-> outstanding_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(OperandFromOwnRing, opnd_valid_i |-> !ring_empty, clk_i, rst_ni)
  `MVU_ASSERT(OneWriteSource, !(funnel_load && gather_load), clk_i, rst_ni)
  `MVU_ASSERT(WriteSlotIsHead, wr_valid_o |-> wr_o.slot == ring[head_ptr].slot, clk_i, rst_ni)

endmodule
