// Integer multiply and divide unit. Instructions wait in a slot-indexed table
// and an order queue, and a stepper walks each one group by group with one
// operand request per step. Multiply steps run down a three-stage pipeline
// that cannot stall, so a step pops its operands only while it holds a
// write-back credit. A divide step holds the operand stage until the divider
// has finished the whole group, which keeps every result in step order.
`include "mvu_assert.svh"

module mvu_imul
  import mvu_pkg::*;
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
  output cpl_t cpl_o
);

  // A step holds a credit from its operands to its write. We need five credits
  // for one step per cycle because a returned credit is spent a cycle later
  // behind the registered operand ready.
  localparam int unsigned WbDepth = 4;
  localparam int unsigned Credits = WbDepth + 1;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned StepW = 5;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned CtxFinal = StepW;

  typedef enum logic [1:0] {
    PICK_LOW    = 2'd0,
    PICK_HIGH   = 2'd1,
    PICK_SCALED = 2'd2
  } pick_e;

  typedef struct packed {
    imul_op_e          op;
    vsew_e             width;
    vsew_e             eew_a;
    vsew_e             eew_b;
    logic              read_a;
    logic              scalar_a;
    logic              read_c;
    logic              sext_a;
    logic              sext_b;
    logic              mask_read;
    logic              mask_gates;
    logic [VL_W-1:0]   vl;
    logic [StepW-1:0]  first_step;
    logic [StepW-1:0]  final_step;
    logic [VREG_W-1:0] vd;
    logic [VREG_W-1:0] vs1;
    logic [VREG_W-1:0] vs2;
    logic [LANE_W-1:0] scalar;
    vxrm_e             vxrm;
    logic              divide;
    logic              div_signed;
    logic              div_remainder;
    logic              multiplicand_from_c;
    logic              multiplicand_signed;
    logic              multiplier_signed;
    logic              invert;
    pick_e             pick;
  } entry_t;

  typedef struct packed {
    wr_req_t req;
    logic    final_step;
    logic    sat;
  } wb_entry_t;

  // Scalar replicated over a lane
  function automatic logic [LANE_W-1:0] scalar_lane(
      input logic [XLEN-1:0] value, input vsew_e width, input logic widen, input logic sign);
    logic [LANE_W-1:0] extended;
    extended = value;
    if (widen) begin
      unique case (width)
        SEW_16:  extended = {{56{sign & value[7]}}, value[7:0]};
        SEW_32:  extended = {{48{sign & value[15]}}, value[15:0]};
        default: extended = {{32{sign & value[31]}}, value[31:0]};
      endcase
    end
    unique case (width)
      SEW_8:   return {8{extended[7:0]}};
      SEW_16:  return {4{extended[15:0]}};
      SEW_32:  return {2{extended[31:0]}};
      default: return extended;
    endcase
  endfunction

  function automatic logic [2:0] elem_log(input vsew_e width);
    return 3'(ElemLogMax) - 3'(width);
  endfunction

  // Source selector per step
  function automatic opnd_sel_t source_select(
      input logic use_source, input logic [VREG_W-1:0] vreg, input vsew_e eew, input vsew_e width,
      input logic [StepW-1:0] step, input logic first, input logic final_step, input logic sext);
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
      sel.sext  = sext;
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
    imul_op_e op;
    logic widen;
    logic [ElemCountW-1:0] per_step;
    logic [VL_W:0] rounded_vl;
    logic [VL_W:0] end_step;

    op = imul_op_e'(disp_uop.op);
    widen = op inside {IMUL_WMULU, IMUL_WMUL, IMUL_WMULSU, IMUL_WMACCU, IMUL_WMACC, IMUL_WMACCSU,
        IMUL_WMACCUS};

    disp_entry = '0;
    disp_entry.op = op;
    disp_entry.width = widen ? vsew_e'(disp_uop.sew + 2'd1) : disp_uop.sew;
    disp_entry.eew_a = disp_uop.sew;
    disp_entry.eew_b = disp_uop.sew;
    disp_entry.read_a = (disp_uop.src_a == SRC_VEC);
    disp_entry.scalar_a = (disp_uop.src_a == SRC_SCALAR);
    disp_entry.read_c = op inside {IMUL_MACC, IMUL_NMSAC, IMUL_MADD, IMUL_NMSUB, IMUL_WMACCU,
        IMUL_WMACC, IMUL_WMACCSU, IMUL_WMACCUS};
    disp_entry.sext_a = op inside {IMUL_WMUL, IMUL_WMACC, IMUL_WMACCSU};
    disp_entry.sext_b = op inside {IMUL_WMUL, IMUL_WMULSU, IMUL_WMACC, IMUL_WMACCUS};
    disp_entry.mask_read = !disp_uop.vm;
    disp_entry.mask_gates = !disp_uop.vm;
    disp_entry.vl = disp_uop.vl;
    disp_empty = (disp_uop.vl == '0);

    per_step = ElemCountW'(MAX_GROUP_ELEMS) >> disp_entry.width;
    rounded_vl = (VL_W + 1)'(disp_uop.vl) + (VL_W + 1)'(per_step - 1'b1);
    end_step = rounded_vl >> elem_log(disp_entry.width);
    disp_entry.first_step = '0;
    disp_entry.final_step = StepW'(end_step - 1'b1);

    disp_entry.vd = disp_uop.vd;
    disp_entry.vs1 = disp_uop.vs1;
    disp_entry.vs2 = disp_uop.vs2;
    disp_entry.scalar = scalar_lane(disp_uop.scalar, disp_entry.width, widen, disp_entry.sext_a);
    disp_entry.vxrm = disp_uop.vxrm;

    disp_entry.divide = op inside {IMUL_DIVU, IMUL_DIV, IMUL_REMU, IMUL_REM};
    disp_entry.div_signed = op inside {IMUL_DIV, IMUL_REM};
    disp_entry.div_remainder = op inside {IMUL_REMU, IMUL_REM};

    // vmadd and vnmsub multiply vd and add vs2. The negated forms invert the
    // addend and the sum, since -(p) + c = ~(p + ~c).
    disp_entry.multiplicand_from_c = op inside {IMUL_MADD, IMUL_NMSUB};
    disp_entry.multiplicand_signed = (op != IMUL_MULHU);
    disp_entry.multiplier_signed = !(op inside {IMUL_MULHU, IMUL_MULHSU});
    disp_entry.invert = op inside {IMUL_NMSAC, IMUL_NMSUB};
    unique case (op)
      IMUL_MULH, IMUL_MULHU, IMUL_MULHSU: disp_entry.pick = PICK_HIGH;
      IMUL_SMUL: disp_entry.pick = PICK_SCALED;
      default: disp_entry.pick = PICK_LOW;
    endcase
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

  // Stepper and request register

  entry_t              head;
  logic                head_fresh_q;
  logic    [StepW-1:0] step_q;
  logic    [StepW-1:0] step;
  logic                step_final;
  logic                rq_load;
  logic                step_issue;
  logic                rq_valid_q;
  op_req_t             rq_q;
  op_req_t             rq_d;

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    logic [7:0] next_base;
    logic boundary;

    head = table_q[order_slot];
    step = head_fresh_q ? head.first_step : step_q;
    step_final = (step == head.final_step);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = order_valid && rq_load;
    order_pop = step_issue && step_final;

    step_base = ELEM_IDX_W'(step) << elem_log(head.width);
    next_base = step_base[7:0] + (8'd1 << elem_log(head.width));
    boundary = (next_base == 8'd0);

    rq_d = '0;
    rq_d.slot = order_slot;
    rq_d.a = source_select(head.read_a, head.vs1, head.eew_a, head.width, step, head_fresh_q,
                           step_final, head.sext_a);
    rq_d.b = source_select(1'b1, head.vs2, head.eew_b, head.width, step, head_fresh_q, step_final,
                           head.sext_b);
    rq_d.c = source_select(head.read_c, head.vd, head.width, head.width, step, head_fresh_q,
                           step_final, 1'b0);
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
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_issue) begin
      rq_q <= rq_d;
    end
  end

  assign rq_valid_o = rq_valid_q;
  assign rq_o = rq_q;

  // Operand stage

  logic                     credit_pop;
  logic   [    CreditW-1:0] credits_q;
  logic   [    CreditW-1:0] credits_d;
  logic                     opnd_ready_q;
  logic                     opnd_ready_d;
  logic                     opnd_fire;
  logic                     r0_valid_d;
  logic                     r0_divide_d;
  logic                     r0_valid_q;
  logic   [     SLOT_W-1:0] r0_slot_q;
  logic   [      StepW-1:0] r0_step_q;
  logic                     r0_final_q;
  logic   [    GROUP_W-1:0] r0_a_q;
  logic   [    GROUP_W-1:0] r0_b_q;
  logic   [    GROUP_W-1:0] r0_c_q;
  logic   [MASK_STEP_W-1:0] r0_mask_q;
  entry_t                   r0;
  entry_t                   r0_entry_q;
  entry_t                   opnd_entry;
  logic                     r0_leave;
  logic                     div_busy;
  logic                     div_done;
  logic                     div_done_next;
  logic   [    GROUP_W-1:0] div_result;

  // Read the step's table entry at capture to keep the slot table's select
  // off the paths into the lanes and the divider
  assign opnd_entry = table_q[opnd_i.slot];
  assign r0 = r0_entry_q;
  assign r0_leave = r0_valid_q && (!r0.divide || div_done);
  assign opnd_fire = opnd_valid_i && opnd_ready_q;
  assign opnd_ready_o = opnd_ready_q;

  // Next cycle's ready, to drive the port from a register
  always_comb begin
    r0_valid_d = opnd_fire || (r0_valid_q && !r0_leave);
    r0_divide_d = opnd_fire ? opnd_entry.divide : r0.divide;
    credits_d = credits_q - CreditW'(opnd_fire) + CreditW'(credit_pop);
    opnd_ready_d = (credits_d != '0) && (!r0_valid_d || !r0_divide_d || div_done_next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
      credits_q <= CreditW'(Credits);
      opnd_ready_q <= 1'b1;
    end else begin
      r0_valid_q <= r0_valid_d;
      credits_q <= credits_d;
      opnd_ready_q <= opnd_ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_fire) begin
      r0_slot_q  <= opnd_i.slot;
      r0_entry_q <= opnd_entry;
      r0_step_q  <= opnd_i.ctx[StepW-1:0];
      r0_final_q <= opnd_i.ctx[CtxFinal];
      r0_a_q     <= opnd_i.a;
      r0_b_q     <= opnd_i.b;
      r0_c_q     <= opnd_i.c;
      r0_mask_q  <= opnd_i.mask;
    end
  end

  // Active elements of the step
  logic [MASK_STEP_W-1:0] r0_active;

  always_comb begin
    logic [  ELEM_IDX_W:0] step_base;
    logic [ElemCountW-1:0] per_step;
    logic [ElemCountW-1:0] upper;

    per_step  = ElemCountW'(MAX_GROUP_ELEMS) >> r0.width;
    step_base = (ELEM_IDX_W + 1)'(r0_step_q) << elem_log(r0.width);

    if ((ELEM_IDX_W + 1)'(r0.vl) <= step_base) begin
      upper = '0;
    end else if ((ELEM_IDX_W + 1)'(r0.vl) - step_base >= (ELEM_IDX_W + 1)'(per_step)) begin
      upper = per_step;
    end else begin
      upper = ElemCountW'((ELEM_IDX_W + 1)'(r0.vl) - step_base);
    end

    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      r0_active[elem] = (ElemCountW'(elem) < upper) && (!r0.mask_gates || r0_mask_q[elem]);
    end
  end

  // Full-group byte enables
  function automatic logic [GROUP_BYTES-1:0] byte_enables(input logic [MASK_STEP_W-1:0] active,
                                                          input vsew_e width);
    logic [GROUP_BYTES-1:0] be;
    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      unique case (width)
        SEW_8:   be[byte_index] = active[byte_index];
        SEW_16:  be[byte_index] = active[byte_index/2];
        SEW_32:  be[byte_index] = active[byte_index/4];
        default: be[byte_index] = active[byte_index/8];
      endcase
    end
    return be;
  endfunction

  // Multiplier pipeline

  logic [GROUP_W-1:0] r0_a;
  logic [GROUP_W-1:0] multiplicand;
  logic [GROUP_W-1:0] addend;
  logic               launch;

  assign r0_a = r0.scalar_a ? {NUM_LANES{r0.scalar}} : r0_a_q;
  assign multiplicand = r0.multiplicand_from_c ? r0_c_q : r0_b_q;
  assign addend = r0.multiplicand_from_c ? r0_b_q : r0_c_q;
  assign launch = r0_valid_q && !r0.divide;

  logic                     p1_valid_q;
  logic   [     SLOT_W-1:0] p1_slot_q;
  logic   [      StepW-1:0] p1_step_q;
  logic                     p1_final_q;
  logic   [MASK_STEP_W-1:0] p1_active_q;
  logic                     p2_valid_q;
  logic   [     SLOT_W-1:0] p2_slot_q;
  logic   [      StepW-1:0] p2_step_q;
  logic                     p2_final_q;
  logic   [MASK_STEP_W-1:0] p2_active_q;
  entry_t                   p1;
  entry_t                   p2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= launch;
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_slot_q   <= r0_slot_q;
    p1_step_q   <= r0_step_q;
    p1_final_q  <= r0_final_q;
    p1_active_q <= r0_active;
    p2_slot_q   <= p1_slot_q;
    p2_step_q   <= p1_step_q;
    p2_final_q  <= p1_final_q;
    p2_active_q <= p1_active_q;
  end

  assign p1 = table_q[p1_slot_q];
  assign p2 = table_q[p2_slot_q];

  logic [    LANE_W-1:0] lane_result[NUM_LANES];
  logic [LANE_BYTES-1:0] lane_sat   [NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    mvu_imul_lane u_lane (
        .clk_i                (clk_i),
        .width_i              (r0.width),
        .multiplicand_i       (multiplicand[LANE_W*lane+:LANE_W]),
        .multiplicand_signed_i(r0.multiplicand_signed),
        .multiplier_i         (r0_a[LANE_W*lane+:LANE_W]),
        .multiplier_signed_i  (r0.multiplier_signed),
        .addend_i             (addend[LANE_W*lane+:LANE_W]),
        .use_addend_i         (r0.read_c),
        .invert_i             (r0.invert),
        .add_width_i          (p1.width),
        .out_width_i          (p2.width),
        .out_select_i         (p2.pick),
        .out_invert_i         (p2.invert),
        .vxrm_i               (p2.vxrm),
        .result_o             (lane_result[lane]),
        .sat_o                (lane_sat[lane])
    );
  end

  // Divider
  mvu_imul_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (r0_valid_q && r0.divide && !div_busy),
      .width_i    (r0.width),
      .signed_i   (r0.div_signed),
      .remainder_i(r0.div_remainder),
      .dividend_i (r0_b_q),
      .divisor_i  (r0_a),
      .busy_o     (div_busy),
      .done_o     (div_done),
      .done_next_o(div_done_next),
      .result_o   (div_result)
  );

  // Write-back queue and write register
  wb_entry_t                         wb_push;
  logic                              wb_push_valid;
  logic                              wb_push_ready;
  logic                              wb_queue_push;
  wb_entry_t                         wb_head;
  logic                              wb_head_valid;
  logic                              wb_head_pop;
  logic                              wb_pop;
  logic      [$clog2(WbDepth+1)-1:0] wb_count;
  logic                              wr_valid_q;
  wb_entry_t                         wr_entry_q;
  logic                              wr_free;
  logic                              write_completes;

  always_comb begin
    logic [MASK_STEP_W-1:0] elem_sat;

    elem_sat = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      unique case (p2.width)
        SEW_8:   elem_sat[8*lane+:8] = lane_sat[lane];
        SEW_16:  elem_sat[4*lane+:4] = lane_sat[lane][3:0];
        SEW_32:  elem_sat[2*lane+:2] = lane_sat[lane][1:0];
        default: elem_sat[lane] = lane_sat[lane][0];
      endcase
    end

    // A step with no active element still goes out as a write with every
    // enable off, because the scoreboard marks a group written only on a
    // write with last set.
    wb_push = '0;
    wb_push.req.kind = WR_FULL;
    wb_push.req.last = 1'b1;
    if (div_done) begin
      wb_push.req.slot = r0_slot_q;
      wb_push.req.group = {r0.vd, 1'b0} + GROUP_IDX_W'(r0_step_q);
      wb_push.req.data = div_result;
      wb_push.req.be = byte_enables(r0_active, r0.width);
      wb_push.final_step = r0_final_q;
    end else begin
      wb_push.req.slot  = p2_slot_q;
      wb_push.req.group = {p2.vd, 1'b0} + GROUP_IDX_W'(p2_step_q);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wb_push.req.data[LANE_W*lane+:LANE_W] = lane_result[lane];
      end
      wb_push.req.be = byte_enables(p2_active_q, p2.width);
      wb_push.final_step = p2_final_q;
      wb_push.sat = |(elem_sat & p2_active_q);
    end
  end

  assign wb_push_valid = p2_valid_q || div_done;

  // A step goes straight to a free write register when the queue is empty,
  // so the register adds no cycle to a write
  assign wr_free = !wr_valid_q || wr_ready_i;
  assign wb_head_pop = wr_free && wb_head_valid;
  assign wb_queue_push = wb_push_valid && !(wr_free && !wb_head_valid);

  mvu_fifo #(
      .DEPTH (WbDepth),
      .data_t(wb_entry_t)
  ) u_wb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wb_queue_push),
      .push_ready_o(wb_push_ready),
      .push_data_i (wb_push),
      .pop_valid_o (wb_head_valid),
      .pop_ready_i (wb_head_pop),
      .pop_data_o  (wb_head),
      .count_o     (wb_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (wr_free) begin
      wr_valid_q <= wb_head_valid || wb_push_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_free && (wb_head_valid || wb_push_valid)) begin
      wr_entry_q <= wb_head_valid ? wb_head : wb_push;
    end
  end

  assign wb_pop = wr_valid_q && wr_ready_i;
  assign credit_pop = wb_pop;
  assign write_completes = wb_pop && wr_entry_q.final_step;
  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_entry_q.req;

  // Completion order

  logic                           sat_run_q;
  logic                           cpl_order_push_ready;
  logic                           cpl_order_valid;
  logic [             SLOT_W-1:0] cpl_order_slot;
  logic [$clog2(NUM_SLOTS+1)-1:0] cpl_order_count;
  logic                           cpl_head_finished;
  logic                           cpl_next;
  logic [          NUM_SLOTS-1:0] finished_q;
  logic [          NUM_SLOTS-1:0] finished_d;
  logic [          NUM_SLOTS-1:0] finished_vxsat_q;
  logic [          NUM_SLOTS-1:0] finished_vxsat_d;
  logic                           cpl_valid_q;
  logic [             SLOT_W-1:0] cpl_slot_q;
  logic                           cpl_vxsat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_run_q <= 1'b0;
    end else if (wb_pop) begin
      sat_run_q <= !wr_entry_q.final_step && (sat_run_q || wr_entry_q.sat);
    end
  end

  // Every instruction enters this queue at dispatch, and completions leave
  // from its head. A vl 0 instruction never steps, so we mark it finished at
  // dispatch and it leaves once the older ones have. A last write that lands
  // while a finished slot is leaving marks its own slot finished and leaves
  // in the next cycle.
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
  assign cpl_next = cpl_order_valid && (cpl_head_finished || write_completes);

  always_comb begin
    finished_d = finished_q;
    finished_vxsat_d = finished_vxsat_q;
    if (cpl_next) begin
      finished_d[cpl_order_slot] = 1'b0;
    end
    if (write_completes && cpl_head_finished) begin
      finished_d[wr_entry_q.req.slot] = 1'b1;
      finished_vxsat_d[wr_entry_q.req.slot] = sat_run_q || wr_entry_q.sat;
    end
    if (disp_fire && disp_empty) begin
      finished_d[disp_i.slot] = 1'b1;
      finished_vxsat_d[disp_i.slot] = 1'b0;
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
    finished_vxsat_q <= finished_vxsat_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_slot_q  <= '0;
      cpl_vxsat_q <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_next;
      if (cpl_next) begin
        cpl_slot_q <= cpl_order_slot;
        cpl_vxsat_q <= cpl_head_finished ? finished_vxsat_q[cpl_order_slot] :
            (sat_run_q || wr_entry_q.sat);
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, vxsat: cpl_vxsat_q, default: '0};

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

  // Unused decode and entry fields
  logic unused_fields;
  assign unused_fields = ^{head, r0, opnd_entry, p1, p2, disp_uop.unit, disp_uop.lmul,
                           disp_uop.eew_d, disp_uop.eew_a, disp_uop.eew_b, disp_uop.mask_dst,
                           disp_uop.vstart, disp_uop.vta, disp_uop.vma, disp_uop.rs2, disp_uop.frm,
                           disp_uop.mem, disp_uop.rd_groups, disp_uop.rd_hold, disp_uop.wr_groups,
                           opnd_i.ctx[CTX_W-1:CtxFinal+1], order_count, wb_count,
                           cpl_order_count};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxFinal < CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsImul, disp_valid_i |-> disp_uop.unit == UNIT_IMUL, clk_i, rst_ni)
  `MVU_ASSERT(DispOpKnown, disp_valid_i |-> disp_uop.op <= OP_W'(IMUL_SMUL), clk_i, rst_ni)
  `MVU_ASSERT(DispSlotFree,
              disp_fire |-> !busy_q[disp_i.slot] || (cpl_valid_q && cpl_slot_q == disp_i.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispNotMaskDst, disp_valid_i |-> !disp_uop.mask_dst, clk_i, rst_ni)
  `MVU_ASSERT(
      DispWidenWidth,
      disp_valid_i && disp_entry.width != disp_uop.sew |-> disp_uop.sew != SEW_64 && disp_uop.eew_d == disp_entry.width,
      clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit,
              disp_valid_i && !disp_empty |-> disp_entry.final_step < StepW'(GROUPS_PER_REG * 8),
              clk_i, rst_ni)

  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(RqSlotBusy, rq_valid_o |-> busy_q[rq_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OpndSlotBusy, opnd_valid_i |-> busy_q[opnd_i.slot], clk_i, rst_ni)
  `MVU_ASSERT(WrSlotBusy, wr_valid_o |-> busy_q[wr_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(CplSlotBusy, cpl_valid_o |-> busy_q[cpl_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OrderNeverFull, disp_valid_i |-> order_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(WriteHasEnables, wr_valid_o |-> wr_o.be != '0 || wr_o.last, clk_i, rst_ni)
  `MVU_ASSERT(StepInRange, order_valid |-> step <= head.final_step, clk_i, rst_ni)
  `MVU_ASSERT(CreditsInRange, credits_q <= CreditW'(Credits), clk_i, rst_ni)
  `MVU_ASSERT(BufferHasRoom, wb_queue_push |-> wb_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(ReadyFromState, opnd_ready_o == ((credits_q != '0) && (!r0_valid_q || r0_leave)),
              clk_i, rst_ni)
  `MVU_ASSERT(DividerAlone, div_done |-> !p2_valid_q && !p1_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(DivideHoldsOperands, r0_valid_q && r0.divide && !div_done |=> r0_valid_q && $stable
                                   (r0_slot_q) && $stable(r0_a_q) && $stable(r0_b_q), clk_i, rst_ni)
  `MVU_ASSERT(CplOrderNeverFull, disp_valid_i |-> cpl_order_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(CplOrderWithinBusy, 32'(cpl_order_count) <= $countones(busy_q), clk_i, rst_ni)
  `MVU_ASSERT(FinishedOnlyBusy, (finished_q & ~busy_q) == '0, clk_i, rst_ni)
  `MVU_ASSERT(
      StepCompletesHead,
      write_completes |-> cpl_order_valid && (cpl_head_finished || wr_o.slot == cpl_order_slot),
      clk_i, rst_ni)
  `MVU_ASSERT(FinishedNotInSteps, order_valid |-> !finished_q[order_slot], clk_i, rst_ni)
  `MVU_COVER(EmptyWaitsForOlder, cpl_order_valid && !cpl_head_finished && finished_q != '0, clk_i,
             rst_ni)
  `MVU_COVER(StepWaitsForEmpty, write_completes && cpl_head_finished, clk_i, rst_ni)

endmodule
