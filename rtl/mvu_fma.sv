// FP fused multiply-add unit. Instructions wait in a slot-indexed table and
// an order queue, and a stepper sends one operand request per destination
// group while it holds a write-back credit. Operands enter a six-stage
// pipeline over four lanes that never stalls, and results wait in the
// write-back buffer for their register file write. Completion follows the
// last group's write and carries the flags of the active elements.
`include "mvu_assert.svh"

module mvu_fma
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
#(
    parameter int unsigned WB_DEPTH = 32
) (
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
    output cpl_t cpl_o
);

  localparam int unsigned StepW = 5;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned Stages = 6;
  localparam int unsigned CreditW = $clog2(WB_DEPTH + 1);
  localparam int unsigned MaxLaneElems = LANE_W / 16;

  typedef struct packed {
    fma_ctl_t          ctl;
    vsew_e             width;
    vsew_e             eew_a;
    vsew_e             eew_b;
    logic              read_a;
    logic              scalar_a;
    logic              read_c;
    logic              mask_read;
    logic [VL_W-1:0]   vl;
    logic [StepW-1:0]  final_step;
    logic [VREG_W-1:0] vd;
    logic [VREG_W-1:0] vs1;
    logic [VREG_W-1:0] vs2;
    logic [LANE_W-1:0] scalar;
  } entry_t;

  function automatic logic [2:0] elem_log(input vsew_e width);
    return 3'(ElemLogMax) - 3'(width);
  endfunction

  // Scalar over a lane. A widening op gets it at SEW in the low half of each
  // wide slot, as the register file spreads vectors.
  function automatic logic [LANE_W-1:0] scalar_lane(input logic [XLEN-1:0] value,
                                                    input vsew_e width, input logic widen);
    logic [LANE_W-1:0] slot;
    slot = value;
    if (widen) begin
      unique case (width)
        SEW_32:  slot = 64'(value[15:0]);
        default: slot = 64'(value[31:0]);
      endcase
    end
    unique case (width)
      SEW_16:  return {4{slot[15:0]}};
      SEW_32:  return {2{slot[31:0]}};
      default: return slot;
    endcase
  endfunction

  // Source selector per step. The final use of a narrow source carries last
  // even when it only reuses the held group.
  function automatic opnd_sel_t source_select(
      input logic use_source, input logic [VREG_W-1:0] vreg, input vsew_e eew, input vsew_e width,
      input logic [StepW-1:0] step, input logic first, input logic final_step);
    opnd_sel_t sel;
    logic [1:0] ratio;
    logic [2:0] part_mask;
    ratio = 2'(width) - 2'(eew);
    part_mask = ~(3'b111 << ratio);
    sel = '0;
    if (use_source) begin
      sel.valid = 1'b1;
      sel.part  = 3'(step) & part_mask;
      sel.read  = (sel.part == 3'd0) || first;
      sel.last  = (sel.part == part_mask) || final_step;
      sel.group = {vreg, 1'b0} + GROUP_IDX_W'(step >> ratio);
      sel.eew   = eew;
      sel.ratio = ratio;
    end
    return sel;
  endfunction

  // Dispatch decode

  uop_t   disp_uop;
  entry_t disp_entry;
  logic   disp_empty;
  logic   disp_fire;

  assign disp_uop = disp_i.uop;

  always_comb begin
    fma_op_e op;
    logic widen, wide_b, add_form, mul_form, macc_form;
    logic [ElemCountW-1:0] per_step;
    logic [VL_W:0] end_step;
    vsew_e fmt_a, fmt_b, fmt_c;

    op = fma_op_e'(disp_uop.op);
    widen = op inside {FMA_WADD, FMA_WSUB, FMA_WADDW, FMA_WSUBW, FMA_WMUL, FMA_WMACC, FMA_WNMACC,
                       FMA_WMSAC, FMA_WNMSAC};
    wide_b = op inside {FMA_WADDW, FMA_WSUBW};
    add_form = op inside {FMA_ADD, FMA_SUB, FMA_RSUB, FMA_WADD, FMA_WSUB, FMA_WADDW, FMA_WSUBW};
    mul_form = op inside {FMA_MUL, FMA_WMUL};
    macc_form = op inside {FMA_MACC, FMA_NMACC, FMA_MSAC, FMA_NMSAC, FMA_WMACC, FMA_WNMACC,
                           FMA_WMSAC, FMA_WNMSAC};

    disp_entry = '0;
    disp_entry.width = widen ? vsew_e'(disp_uop.sew + 2'd1) : disp_uop.sew;
    disp_entry.eew_a = widen ? disp_uop.sew : disp_entry.width;
    disp_entry.eew_b = (widen && !wide_b) ? disp_uop.sew : disp_entry.width;
    disp_entry.read_a = (disp_uop.src_a == SRC_VEC);
    disp_entry.scalar_a = (disp_uop.src_a == SRC_SCALAR);
    disp_entry.read_c = !add_form && !mul_form;
    disp_entry.mask_read = !disp_uop.vm;

    fmt_a = disp_entry.eew_a;
    fmt_b = disp_entry.eew_b;
    fmt_c = disp_entry.width;

    // Operand routing
    disp_entry.ctl = '0;
    disp_entry.ctl.fmt_dst = disp_entry.width;
    disp_entry.ctl.rm = disp_uop.frm;
    if (add_form) begin
      disp_entry.ctl.sel_m1  = FSRC_B;
      disp_entry.ctl.fmt_m1  = fmt_b;
      disp_entry.ctl.sel_m2  = FSRC_CONST;
      disp_entry.ctl.fmt_m2  = fmt_b;
      disp_entry.ctl.sel_add = FSRC_A;
      disp_entry.ctl.fmt_add = fmt_a;
    end else if (mul_form) begin
      disp_entry.ctl.sel_m1  = FSRC_B;
      disp_entry.ctl.fmt_m1  = fmt_b;
      disp_entry.ctl.sel_m2  = FSRC_A;
      disp_entry.ctl.fmt_m2  = fmt_a;
      disp_entry.ctl.sel_add = FSRC_CONST;
      disp_entry.ctl.fmt_add = fmt_c;
    end else if (macc_form) begin
      disp_entry.ctl.sel_m1  = FSRC_A;
      disp_entry.ctl.fmt_m1  = fmt_a;
      disp_entry.ctl.sel_m2  = FSRC_B;
      disp_entry.ctl.fmt_m2  = fmt_b;
      disp_entry.ctl.sel_add = FSRC_C;
      disp_entry.ctl.fmt_add = fmt_c;
    end else begin
      disp_entry.ctl.sel_m1  = FSRC_A;
      disp_entry.ctl.fmt_m1  = fmt_a;
      disp_entry.ctl.sel_m2  = FSRC_C;
      disp_entry.ctl.fmt_m2  = fmt_c;
      disp_entry.ctl.sel_add = FSRC_B;
      disp_entry.ctl.fmt_add = fmt_b;
    end
    disp_entry.ctl.neg_prod = op inside {FMA_RSUB, FMA_NMACC, FMA_NMSAC, FMA_NMADD, FMA_NMSUB,
                                         FMA_WNMACC, FMA_WNMSAC};
    disp_entry.ctl.neg_add = op inside {FMA_SUB, FMA_WSUB, FMA_WSUBW, FMA_NMACC, FMA_MSAC,
                                        FMA_NMADD, FMA_MSUB, FMA_WNMACC, FMA_WMSAC};

    disp_entry.vl = disp_uop.vl;
    disp_empty = (disp_uop.vl == '0);
    per_step = ElemCountW'(MAX_GROUP_ELEMS) >> disp_entry.width;
    end_step = ((VL_W + 1)'(disp_uop.vl) + (VL_W + 1)'(per_step - 1'b1)) >>
        elem_log(disp_entry.width);
    disp_entry.final_step = StepW'(end_step - 1'b1);

    disp_entry.vd = disp_uop.vd;
    disp_entry.vs1 = disp_uop.vs1;
    disp_entry.vs2 = disp_uop.vs2;
    disp_entry.scalar = scalar_lane(disp_uop.scalar, disp_entry.width, widen);
  end

  // Instruction table and dispatch order

  entry_t                           table_q          [NUM_SLOTS];
  logic   [          NUM_SLOTS-1:0] busy_q;
  logic   [          NUM_SLOTS-1:0] busy_d;

  logic                             order_push_ready;
  logic                             order_valid;
  logic   [             SLOT_W-1:0] order_slot;
  logic                             order_pop;
  logic   [$clog2(NUM_SLOTS+1)-1:0] order_count;

  // Always ready. The order queue holds each slot at most once and a slot is
  // given out again only after it completes here, so the queue never fills.
  assign disp_ready_o = 1'b1;
  assign disp_fire = disp_valid_i;

  mvu_fifo #(
      .DEPTH (NUM_SLOTS),
      .data_t(logic [SLOT_W-1:0])
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(disp_valid_i && !disp_empty),
      .push_ready_o(order_push_ready),
      .push_data_i (disp_i.slot),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_slot),
      .count_o     (order_count)
  );

  always_ff @(posedge clk_i) begin
    if (disp_fire) begin
      table_q[disp_i.slot] <= disp_entry;
    end
  end

  // Stepper, credit and request register

  entry_t                head;
  logic                  head_fresh_q;
  logic    [  StepW-1:0] step_q;
  logic    [  StepW-1:0] step;
  logic                  step_final;
  logic                  rq_load;
  logic                  step_issue;
  logic                  rq_valid_q;
  op_req_t               rq_q;
  op_req_t               rq_d;
  logic    [CreditW-1:0] credit_q;
  logic                  wb_pop;
  logic                  wb_completes;

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    logic [7:0] next_base;
    logic boundary;

    head = table_q[order_slot];
    step = head_fresh_q ? '0 : step_q;
    step_final = (step == head.final_step);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = order_valid && rq_load && (credit_q != '0);
    order_pop = step_issue && step_final;

    step_base = ELEM_IDX_W'(step) << elem_log(head.width);
    next_base = step_base[7:0] + (8'd1 << elem_log(head.width));
    boundary = (next_base == 8'd0);

    rq_d = '0;
    rq_d.slot = order_slot;
    rq_d.a = source_select(head.read_a, head.vs1, head.eew_a, head.width, step, head_fresh_q,
                           step_final);
    rq_d.b = source_select(1'b1, head.vs2, head.eew_b, head.width, step, head_fresh_q, step_final);
    rq_d.c =
        source_select(head.read_c, head.vd, head.width, head.width, step, head_fresh_q, step_final);
    rq_d.mask_valid = head.mask_read;
    rq_d.mask_base = step_base;
    rq_d.mask_last = head.mask_read && (step_final || boundary);
    rq_d = hold_mask_groups(rq_d);
    rq_d.dst_valid = 1'b1;
    rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(step);
    rq_d.ctx[StepW-1:0] = step;
    rq_d.ctx[CtxFinal] = step_final;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q <= 1'b1;
      step_q <= '0;
      rq_valid_q <= 1'b0;
      credit_q <= CreditW'(WB_DEPTH);
    end else begin
      if (order_pop) begin
        head_fresh_q <= 1'b1;
      end else if (step_issue) begin
        head_fresh_q <= 1'b0;
        step_q <= step + 1'b1;
      end
      if (rq_load) begin
        rq_valid_q <= step_issue;
      end
      credit_q <= credit_q - CreditW'(step_issue) + CreditW'(wb_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_issue) begin
      rq_q <= rq_d;
    end
  end

  assign rq_valid_o = rq_valid_q;
  assign rq_o = rq_q;

  // Operand register. Operands are always taken because every step in flight
  // holds a credit. We read the step's table entry here so the lanes get
  // their controls from a register.

  logic                     op_valid_q;
  logic   [     SLOT_W-1:0] op_slot_q;
  logic   [      StepW-1:0] op_step_q;
  logic                     op_final_q;
  logic   [    GROUP_W-1:0] op_a_q;
  logic   [    GROUP_W-1:0] op_b_q;
  logic   [    GROUP_W-1:0] op_c_q;
  logic   [MASK_STEP_W-1:0] op_mask_q;
  entry_t                   op_entry_q;
  entry_t                   opnd_entry;

  assign opnd_ready_o = 1'b1;
  assign opnd_entry   = table_q[opnd_i.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= opnd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_valid_i) begin
      op_slot_q <= opnd_i.slot;
      op_step_q <= opnd_i.ctx[StepW-1:0];
      op_final_q <= opnd_i.ctx[CtxFinal];
      op_a_q <= opnd_entry.scalar_a ? {NUM_LANES{opnd_entry.scalar}} : opnd_i.a;
      op_entry_q <= opnd_entry;
      op_b_q <= opnd_i.b;
      op_c_q <= opnd_i.c;
      op_mask_q <= opnd_i.mask;
    end
  end

  // Active elements of the step

  entry_t exec;
  logic [MASK_STEP_W-1:0] exec_active;

  assign exec = op_entry_q;

  always_comb begin
    logic [  ELEM_IDX_W:0] step_base;
    logic [ElemCountW-1:0] per_step;
    per_step  = ElemCountW'(MAX_GROUP_ELEMS) >> exec.width;
    step_base = (ELEM_IDX_W + 1)'(op_step_q) << elem_log(exec.width);
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      exec_active[elem] = (ElemCountW'(elem) < per_step) &&
          (step_base + (ELEM_IDX_W + 1)'(elem) < (ELEM_IDX_W + 1)'(exec.vl)) &&
          (!exec.mask_read || op_mask_q[elem]);
    end
  end

  // Control pipeline beside the lanes

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [StepW-1:0]       step;
    logic                   final_step;
    vsew_e                  width;
    logic [GROUP_IDX_W-1:0] group;
    logic [MASK_STEP_W-1:0] active;
  } pipe_t;

  logic  [Stages:1] pipe_valid_q;
  pipe_t            pipe_q       [Stages+1];
  pipe_t            pipe_in;

  always_comb begin
    pipe_in.slot = op_slot_q;
    pipe_in.step = op_step_q;
    pipe_in.final_step = op_final_q;
    pipe_in.width = exec.width;
    pipe_in.group = {exec.vd, 1'b0} + GROUP_IDX_W'(op_step_q);
    pipe_in.active = exec_active;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[Stages-1:1], op_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[1] <= pipe_in;
    for (int stage = 2; stage <= Stages; stage++) begin
      pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  // Lanes

  pipe_t                                        last_stage;
  logic  [NUM_LANES-1:0][      LANE_W-1:0]      lane_result;
  logic  [NUM_LANES-1:0][MaxLaneElems-1:0][4:0] lane_flags;

  assign last_stage = pipe_q[Stages];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    mvu_fma_lane u_lane (
        .clk_i   (clk_i),
        .ctl_i   (exec.ctl),
        .a_i     (op_a_q[LANE_W*lane+:LANE_W]),
        .b_i     (op_b_q[LANE_W*lane+:LANE_W]),
        .c_i     (op_c_q[LANE_W*lane+:LANE_W]),
        .result_o(lane_result[lane]),
        .flags_o (lane_flags[lane])
    );
  end

  // Last-stage flags in group order
  logic [MASK_STEP_W-1:0][4:0] elem_flags;
  logic [GROUP_BYTES-1:0] result_be;
  logic [4:0] step_flags;

  always_comb begin
    elem_flags = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      unique case (last_stage.width)
        SEW_16: begin
          for (int slot = 0; slot < 4; slot++) begin
            elem_flags[4*lane+slot] = lane_flags[lane][slot];
          end
        end
        SEW_32: begin
          for (int slot = 0; slot < 2; slot++) begin
            elem_flags[2*lane+slot] = lane_flags[lane][slot];
          end
        end
        default: elem_flags[lane] = lane_flags[lane][0];
      endcase
    end

    step_flags = '0;
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      if (last_stage.active[elem]) begin
        step_flags |= elem_flags[elem];
      end
    end

    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      unique case (last_stage.width)
        SEW_16:  result_be[byte_index] = last_stage.active[byte_index/2];
        SEW_32:  result_be[byte_index] = last_stage.active[byte_index/4];
        default: result_be[byte_index] = last_stage.active[byte_index/8];
      endcase
    end
  end

  // Write-back buffer. A step with no active element still takes an entry and
  // goes out as a write with no enables, to keep completion behind the last
  // step and to bring the group's last mark to the register file.

  wb_ctl_t                          wb_push_ctl;
  logic                             wb_valid;
  wb_ctl_t                          wb_head;
  logic    [           GROUP_W-1:0] wb_head_data;
  logic    [$clog2(WB_DEPTH+1)-1:0] wb_count;

  always_comb begin
    wb_push_ctl.final_step = last_stage.final_step;
    wb_push_ctl.slot = last_stage.slot;
    wb_push_ctl.group = last_stage.group;
    wb_push_ctl.fflags = step_flags;
    wb_push_ctl.be = result_be;
  end

  mvu_fma_wb #(
      .DEPTH(WB_DEPTH)
  ) u_wb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (pipe_valid_q[Stages]),
      .push_ctl_i (wb_push_ctl),
      .push_data_i(lane_result),
      .valid_o    (wb_valid),
      .pop_i      (wb_pop),
      .head_ctl_o (wb_head),
      .head_data_o(wb_head_data),
      .count_o    (wb_count)
  );

  assign wb_pop = wb_valid && wr_ready_i;
  assign wb_completes = wb_pop && wb_head.final_step;

  always_comb begin
    wr_o = '0;
    wr_o.slot = wb_head.slot;
    wr_o.group = wb_head.group;
    wr_o.kind = WR_FULL;
    wr_o.data = wb_head_data;
    wr_o.be = wb_head.be;
    wr_o.last = 1'b1;
  end

  assign wr_valid_o = wb_valid;

  // Completion order and accrued flags

  logic [                    4:0] flags_acc_q;
  logic                           cpl_order_push_ready;
  logic                           cpl_order_valid;
  logic [             SLOT_W-1:0] cpl_order_slot;
  logic [$clog2(NUM_SLOTS+1)-1:0] cpl_order_count;
  logic                           cpl_head_finished;
  logic                           cpl_next;
  logic [          NUM_SLOTS-1:0] finished_q;
  logic [          NUM_SLOTS-1:0] finished_d;
  logic [                    4:0] finished_fflags_q    [NUM_SLOTS];
  logic [                    4:0] finished_fflags_d    [NUM_SLOTS];
  logic                           cpl_valid_q;
  logic [             SLOT_W-1:0] cpl_slot_q;
  logic [                    4:0] cpl_fflags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_acc_q <= '0;
    end else if (wb_pop) begin
      flags_acc_q <= wb_head.final_step ? '0 : flags_acc_q | wb_head.fflags;
    end
  end

  // Every instruction enters this queue at dispatch, and completions leave
  // from its head. A vl 0 instruction takes no step and no credit, so we mark
  // it finished at dispatch and it leaves once the older ones have. A last
  // write that drains while a finished slot is leaving marks its own slot
  // finished and leaves in the next cycle.
  mvu_fifo #(
      .DEPTH (NUM_SLOTS),
      .data_t(logic [SLOT_W-1:0])
  ) u_cpl_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(disp_valid_i),
      .push_ready_o(cpl_order_push_ready),
      .push_data_i (disp_i.slot),
      .pop_valid_o (cpl_order_valid),
      .pop_ready_i (cpl_next),
      .pop_data_o  (cpl_order_slot),
      .count_o     (cpl_order_count)
  );

  assign cpl_head_finished = finished_q[cpl_order_slot];
  assign cpl_next = cpl_order_valid && (cpl_head_finished || wb_completes);

  always_comb begin
    finished_d = finished_q;
    finished_fflags_d = finished_fflags_q;
    if (cpl_next) begin
      finished_d[cpl_order_slot] = 1'b0;
    end
    if (wb_completes && cpl_head_finished) begin
      finished_d[wb_head.slot] = 1'b1;
      finished_fflags_d[wb_head.slot] = flags_acc_q | wb_head.fflags;
    end
    if (disp_fire && disp_empty) begin
      finished_d[disp_i.slot] = 1'b1;
      finished_fflags_d[disp_i.slot] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
    end else begin
      finished_q <= finished_d;
    end
  end

  always_ff @(posedge clk_i) begin
    finished_fflags_q <= finished_fflags_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      cpl_slot_q   <= '0;
      cpl_fflags_q <= '0;
    end else begin
      cpl_valid_q <= cpl_next;
      if (cpl_next) begin
        cpl_slot_q <= cpl_order_slot;
        cpl_fflags_q <= cpl_head_finished ? finished_fflags_q[cpl_order_slot] :
            (flags_acc_q | wb_head.fflags);
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  // Completion record
  always_comb begin
    cpl_o = '0;
    cpl_o.slot = cpl_slot_q;
    cpl_o.fflags = cpl_fflags_q;
  end

  // Slot occupancy for checks
  always_comb begin
    busy_d = busy_q;
    if (cpl_valid_q) begin
      busy_d[cpl_slot_q] = 1'b0;
    end
    if (disp_fire) begin
      busy_d[disp_i.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  // Steps in flight
  logic [CreditW:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (CreditW + 1)'(step_issue) -
          (CreditW + 1)'(pipe_valid_q[Stages]);
    end
  end

  // Unused decode and entry fields
  logic unused_fields;
  assign unused_fields = ^{head, exec, disp_uop.unit, disp_uop.lmul, disp_uop.eew_d,
                           disp_uop.eew_a, disp_uop.eew_b, disp_uop.mask_dst, disp_uop.vta,
                           disp_uop.vma, disp_uop.rs2, disp_uop.vxrm, disp_uop.mem,
                           disp_uop.rd_groups, disp_uop.rd_hold, disp_uop.wr_groups,
                           disp_uop.vstart,
                           opnd_i.ctx[CTX_W-1:CtxFinal+1], order_count, wb_count,
                           cpl_order_count, last_stage.step};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxFinal < CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(OpndValidKnown, opnd_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsFma, disp_valid_i |-> disp_uop.unit == UNIT_FMA, clk_i, rst_ni)
  `MVU_ASSERT(DispOpKnown, disp_valid_i |-> disp_uop.op <= OP_W'(FMA_WNMSAC), clk_i, rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispFrmResolved, disp_valid_i |-> disp_uop.frm <= FRM_RMM, clk_i, rst_ni)
  `MVU_ASSERT(DispFpWidth, disp_valid_i |-> disp_entry.width != SEW_8 && disp_uop.sew != SEW_8,
              clk_i, rst_ni)
  `MVU_ASSERT(DispSlotFree,
              disp_fire |-> !busy_q[disp_i.slot] || (cpl_valid_q && cpl_slot_q == disp_i.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit, disp_valid_i && !disp_empty |-> disp_entry.final_step < StepW'(16),
              clk_i, rst_ni)
  `MVU_ASSERT(DispWidthAgrees, disp_valid_i |-> disp_uop.eew_d == disp_entry.width, clk_i, rst_ni)
  `MVU_ASSERT(OrderNeverFull, disp_valid_i |-> order_push_ready, clk_i, rst_ni)

  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(RqSlotBusy, rq_valid_o |-> busy_q[rq_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OpndSlotBusy, opnd_valid_i |-> busy_q[opnd_i.slot], clk_i, rst_ni)
  `MVU_ASSERT(OpndExpected, opnd_valid_i |-> in_flight_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(WrSlotBusy, wr_valid_o |-> busy_q[wr_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(CplSlotBusy, cpl_valid_o |-> busy_q[cpl_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(CreditCoversFlight, 32'(credit_q) + 32'(in_flight_q) + 32'(wb_count) == WB_DEPTH,
              clk_i, rst_ni)
  `MVU_ASSERT(WriteHasEnables, wr_valid_o |-> wr_o.be != '0 || wr_o.last, clk_i, rst_ni)
  `MVU_ASSERT(StepInRange, order_valid |-> step <= head.final_step, clk_i, rst_ni)
  `MVU_ASSERT(CplOrderNeverFull, disp_valid_i |-> cpl_order_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(CplOrderWithinBusy, 32'(cpl_order_count) <= $countones(busy_q), clk_i, rst_ni)
  `MVU_ASSERT(FinishedOnlyBusy, (finished_q & ~busy_q) == '0, clk_i, rst_ni)
  `MVU_ASSERT(
      StepCompletesHead,
      wb_completes |-> cpl_order_valid && (cpl_head_finished || wb_head.slot == cpl_order_slot),
      clk_i, rst_ni)
  `MVU_ASSERT(FinishedNotInSteps, order_valid |-> !finished_q[order_slot], clk_i, rst_ni)
  `MVU_COVER(EmptyWaitsForOlder, cpl_order_valid && !cpl_head_finished && finished_q != '0, clk_i,
             rst_ni)
  `MVU_COVER(StepWaitsForEmpty, wb_completes && cpl_head_finished, clk_i, rst_ni)

endmodule
