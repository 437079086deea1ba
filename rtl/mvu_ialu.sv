// Integer ALU. Dispatched instructions wait in a slot-indexed table and an
// order queue, and a stepper walks each one group by group with one operand
// request per step. Operands are computed across the four lanes in one stage
// and written in the next as full groups, narrow half groups or runs of mask
// bits. Fixed-point steps take one more stage for rounding and saturation,
// and a later step waits behind them to keep order.
`include "mvu_assert.svh"

module mvu_ialu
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

  // At most 16 groups per instruction (LMUL 8, or an EMUL 8 source), so a
  // step count needs five bits
  localparam int unsigned StepW = 5;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned CtxDstLast = StepW + 1;
  localparam int unsigned MaskBitsPerGroup = GROUP_W;

  typedef struct packed {
    ialu_op_e            op;
    vsew_e               width;
    vsew_e               eew_a;
    vsew_e               eew_b;
    logic                narrow;
    logic                mask_dst;
    logic                sext;
    vxrm_e               vxrm;
    logic                read_a;
    logic                scalar_a;
    logic                read_b;
    logic                mask_read;
    logic                mask_gates;
    logic                use_carry;
    logic [VL_W-1:0]     vl;
    logic [VSTART_W-1:0] vstart;
    logic [StepW-1:0]    first_step;
    logic [StepW-1:0]    final_step;
    logic [VREG_W-1:0]   vd;
    logic [VREG_W-1:0]   vs1;
    logic [VREG_W-1:0]   vs2;
    logic [LANE_W-1:0]   scalar;
  } entry_t;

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

  // Source selector per step. The final use of a narrow source carries last
  // even when it only reuses the held group.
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
    ialu_op_e op;
    logic widen;
    logic [ElemCountW-1:0] per_step;
    logic [VL_W:0] rounded_vl;
    logic [VL_W:0] end_step;

    op = ialu_op_e'(disp_uop.op);
    widen = op inside {IALU_WADDU, IALU_WADD, IALU_WSUBU, IALU_WSUB};

    disp_entry = '0;
    disp_entry.op = op;
    disp_entry.narrow = op inside {IALU_NSRL, IALU_NSRA, IALU_NCLIPU, IALU_NCLIP};
    disp_entry.width = (widen || disp_entry.narrow) ? vsew_e'(disp_uop.sew + 2'd1) : disp_uop.sew;
    disp_entry.mask_dst = op inside {IALU_MSEQ, IALU_MSNE, IALU_MSLTU, IALU_MSLT, IALU_MSLEU,
        IALU_MSLE, IALU_MSGTU, IALU_MSGT, IALU_MADC, IALU_MSBC};
    disp_entry.sext = op inside {IALU_WADD, IALU_WSUB, IALU_SEXT};
    disp_entry.vxrm = disp_uop.vxrm;

    // Source widths
    disp_entry.eew_a = (widen || disp_entry.narrow) ? disp_uop.sew : disp_entry.width;
    disp_entry.eew_b = (widen || op inside {IALU_ZEXT, IALU_SEXT}) ? disp_uop.eew_b :
        disp_entry.width;

    disp_entry.read_a = (disp_uop.src_a == SRC_VEC) &&
        !(op inside {IALU_ZEXT, IALU_SEXT, IALU_MVNR});
    disp_entry.scalar_a = (disp_uop.src_a == SRC_SCALAR);
    disp_entry.read_b = (op != IALU_MV);

    // v0 as mask, selector or carry
    disp_entry.mask_read = !disp_uop.vm;
    disp_entry.use_carry = !disp_uop.vm && (op inside {IALU_ADC, IALU_SBC, IALU_MADC, IALU_MSBC});
    disp_entry.mask_gates = !disp_uop.vm &&
        !(op inside {IALU_MERGE, IALU_ADC, IALU_SBC, IALU_MADC, IALU_MSBC});

    disp_entry.vl = disp_uop.vl;
    disp_entry.vstart = disp_uop.vstart;
    disp_empty = (VL_W'(disp_uop.vstart) >= disp_uop.vl);

    per_step = ElemCountW'(MAX_GROUP_ELEMS) >> disp_entry.width;
    rounded_vl = (VL_W + 1)'(disp_uop.vl) + (VL_W + 1)'(per_step - 1'b1);
    end_step = rounded_vl >> elem_log(disp_entry.width);
    disp_entry.first_step = StepW'(disp_uop.vstart >> elem_log(disp_entry.width));
    disp_entry.final_step = StepW'(end_step - 1'b1);

    disp_entry.vd = disp_uop.vd;
    disp_entry.vs1 = disp_uop.vs1;
    disp_entry.vs2 = disp_uop.vs2;
    disp_entry.scalar = scalar_lane(disp_uop.scalar, disp_entry.width, widen, disp_entry.sext);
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
                           step_final, head.sext);
    rq_d.b = source_select(head.read_b, head.vs2, head.eew_b, head.width, step, head_fresh_q,
                           step_final, head.sext);
    rq_d.mask_valid = head.mask_read;
    rq_d.mask_base = step_base;
    rq_d.mask_last = head.mask_read && (step_final || boundary);
    rq_d = hold_mask_groups(rq_d);
    rq_d.dst_valid = 1'b1;

    rq_d.ctx[StepW-1:0] = step;
    rq_d.ctx[CtxFinal] = step_final;
    if (head.mask_dst) begin
      rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(step_base >> $clog2(MaskBitsPerGroup));
      rq_d.ctx[CtxDstLast] = step_final || boundary;
    end else if (head.narrow) begin
      rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(step >> 1);
      rq_d.ctx[CtxDstLast] = step_final || step[0];
    end else begin
      rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(step);
      rq_d.ctx[CtxDstLast] = 1'b1;
    end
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

  // Execute stage

  logic                    e_valid_q;
  logic  [     SLOT_W-1:0] e_slot_q;
  logic  [      StepW-1:0] e_step_q;
  logic                    e_final_q;
  logic                    e_dst_last_q;
  logic  [    GROUP_W-1:0] e_a_q;
  logic  [    GROUP_W-1:0] e_b_q;
  logic  [MASK_STEP_W-1:0] e_mask_q;
  logic                    e_fixed;
  logic                    e_to_f;
  logic                    e_to_w;
  logic                    f_valid_q;
  logic                    f_free;
  logic                    w_free;
  logic                    e_free;
  logic                    skid_valid_q;
  opnd_t                   skid_q;
  logic                    in_valid;
  opnd_t                   in_opnd;

  // Stage moves in order
  assign e_to_f = e_valid_q && e_fixed && f_free;
  assign e_to_w = e_valid_q && !e_fixed && !f_valid_q && w_free;
  assign e_free = !e_valid_q || e_to_f || e_to_w;

  // Drive the operand ready from the skid register because the stall behind
  // it reaches back from the register file's write ready
  assign opnd_ready_o = !skid_valid_q;
  assign in_valid = skid_valid_q || opnd_valid_i;
  assign in_opnd = skid_valid_q ? skid_q : opnd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= in_valid && !e_free;
    end
  end

  // The skid takes the selected operand every cycle, which holds it while
  // full and shares the select with the stage behind it
  always_ff @(posedge clk_i) begin
    skid_q <= in_opnd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (e_free) begin
      e_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid && e_free) begin
      e_slot_q <= in_opnd.slot;
      e_step_q <= in_opnd.ctx[StepW-1:0];
      e_final_q <= in_opnd.ctx[CtxFinal];
      e_dst_last_q <= in_opnd.ctx[CtxDstLast];
      e_a_q <= in_opnd.a;
      e_b_q <= in_opnd.b;
      e_mask_q <= in_opnd.mask;
    end
  end

  entry_t                  exec;
  logic   [   GROUP_W-1:0] exec_a;
  logic   [LANE_BYTES-1:0] lane_v0          [NUM_LANES];
  logic   [    LANE_W-1:0] lane_early       [NUM_LANES];
  logic   [  LANE_W/2-1:0] lane_early_narrow[NUM_LANES];
  logic   [LANE_BYTES-1:0] lane_flag        [NUM_LANES];
  logic   [    LANE_W-1:0] lane_late        [NUM_LANES];
  logic   [  LANE_W/2-1:0] lane_late_narrow [NUM_LANES];
  logic   [LANE_BYTES-1:0] lane_sat         [NUM_LANES];
  entry_t                  late;

  assign exec    = table_q[e_slot_q];
  assign exec_a  = exec.scalar_a ? {NUM_LANES{exec.scalar}} : e_a_q;
  assign e_fixed = (exec.op >= IALU_SADDU);

  // Mask bits per lane
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      unique case (exec.width)
        SEW_8:   lane_v0[lane] = e_mask_q[8*lane+:8];
        SEW_16:  lane_v0[lane] = {4'b0, e_mask_q[4*lane+:4]};
        SEW_32:  lane_v0[lane] = {6'b0, e_mask_q[2*lane+:2]};
        default: lane_v0[lane] = {7'b0, e_mask_q[lane]};
      endcase
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    mvu_ialu_lane u_lane (
        .clk_i         (clk_i),
        .load_i        (e_to_f),
        .op_i          (exec.op),
        .width_i       (exec.width),
        .use_carry_i   (exec.use_carry),
        .a_i           (exec_a[LANE_W*lane+:LANE_W]),
        .b_i           (e_b_q[LANE_W*lane+:LANE_W]),
        .v0_i          (lane_v0[lane]),
        .late_op_i     (late.op),
        .late_width_i  (late.width),
        .vxrm_i        (late.vxrm),
        .early_result_o(lane_early[lane]),
        .flag_o        (lane_flag[lane]),
        .early_narrow_o(lane_early_narrow[lane]),
        .result_o      (lane_late[lane]),
        .narrow_o      (lane_late_narrow[lane]),
        .sat_o         (lane_sat[lane])
    );
  end

  // Active elements of the step
  logic [MASK_STEP_W-1:0] active;

  always_comb begin
    logic [  ELEM_IDX_W:0] step_base;
    logic [ElemCountW-1:0] per_step;
    logic [ElemCountW-1:0] upper;
    logic [ElemCountW-1:0] lower;

    per_step  = ElemCountW'(MAX_GROUP_ELEMS) >> exec.width;
    step_base = (ELEM_IDX_W + 1)'(e_step_q) << elem_log(exec.width);

    if ((ELEM_IDX_W + 1)'(exec.vl) <= step_base) begin
      upper = '0;
    end else if ((ELEM_IDX_W + 1)'(exec.vl) - step_base >= (ELEM_IDX_W + 1)'(per_step)) begin
      upper = per_step;
    end else begin
      upper = ElemCountW'((ELEM_IDX_W + 1)'(exec.vl) - step_base);
    end

    if ((ELEM_IDX_W + 1)'(exec.vstart) <= step_base) begin
      lower = '0;
    end else if ((ELEM_IDX_W + 1)'(exec.vstart) - step_base >= (ELEM_IDX_W + 1)'(per_step)) begin
      lower = per_step;
    end else begin
      lower = ElemCountW'((ELEM_IDX_W + 1)'(exec.vstart) - step_base);
    end

    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      active[elem] = (ElemCountW'(elem) >= lower) && (ElemCountW'(elem) < upper) &&
          (!exec.mask_gates || e_mask_q[elem]);
    end
  end

  // Rounding stage

  logic [     SLOT_W-1:0] f_slot_q;
  logic [      StepW-1:0] f_step_q;
  logic                   f_final_q;
  logic                   f_dst_last_q;
  logic [MASK_STEP_W-1:0] f_active_q;
  logic                   f_advance;

  assign f_advance = f_valid_q && w_free;
  assign f_free = !f_valid_q || w_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else if (f_free) begin
      f_valid_q <= e_to_f;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_to_f) begin
      f_slot_q <= e_slot_q;
      f_step_q <= e_step_q;
      f_final_q <= e_final_q;
      f_dst_last_q <= e_dst_last_q;
      f_active_q <= active;
    end
  end

  assign late = table_q[f_slot_q];

  // Saturation of the active elements
  logic step_sat;

  always_comb begin
    logic [MASK_STEP_W-1:0] elem_sat;
    elem_sat = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      unique case (late.width)
        SEW_8:   elem_sat[8*lane+:8] = lane_sat[lane];
        SEW_16:  elem_sat[4*lane+:4] = lane_sat[lane][3:0];
        SEW_32:  elem_sat[2*lane+:2] = lane_sat[lane][1:0];
        default: elem_sat[lane] = lane_sat[lane][0];
      endcase
    end
    step_sat = |(elem_sat & f_active_q);
  end

  // Write request, rounding stage first
  entry_t                    out;
  logic    [      StepW-1:0] out_step;
  logic    [MASK_STEP_W-1:0] out_active;
  logic    [     LANE_W-1:0] out_result [NUM_LANES];
  logic    [   LANE_W/2-1:0] out_narrow [NUM_LANES];
  wr_req_t                   exec_wr;

  always_comb begin
    out = f_valid_q ? late : exec;
    out_step = f_valid_q ? f_step_q : e_step_q;
    out_active = f_valid_q ? f_active_q : active;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      out_result[lane] = f_valid_q ? lane_late[lane] : lane_early[lane];
      out_narrow[lane] = f_valid_q ? lane_late_narrow[lane] : lane_early_narrow[lane];
    end
  end

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    step_base = ELEM_IDX_W'(out_step) << elem_log(out.width);

    exec_wr = '0;
    exec_wr.slot = f_valid_q ? f_slot_q : e_slot_q;
    exec_wr.last = f_valid_q ? f_dst_last_q : e_dst_last_q;

    if (out.mask_dst) begin
      exec_wr.kind = WR_MASK;
      exec_wr.group = {out.vd, 1'b0} + GROUP_IDX_W'(step_base >> $clog2(MaskBitsPerGroup));
      exec_wr.bit_offset = step_base[7:0];
      exec_wr.be = out_active;
      unique case (out.width)
        SEW_8: exec_wr.data[31:0] = {lane_flag[3], lane_flag[2], lane_flag[1], lane_flag[0]};
        SEW_16:
        exec_wr.data[15:0] = {
          lane_flag[3][3:0], lane_flag[2][3:0], lane_flag[1][3:0], lane_flag[0][3:0]
        };
        SEW_32:
        exec_wr.data[7:0] = {
          lane_flag[3][1:0], lane_flag[2][1:0], lane_flag[1][1:0], lane_flag[0][1:0]
        };
        default:
        exec_wr.data[3:0] = {lane_flag[3][0], lane_flag[2][0], lane_flag[1][0], lane_flag[0][0]};
      endcase
    end else if (out.narrow) begin
      exec_wr.kind  = WR_NARROW;
      exec_wr.group = {out.vd, 1'b0} + GROUP_IDX_W'(out_step >> 1);
      exec_wr.half  = out_step[0];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        exec_wr.data[LANE_W*lane+:LANE_W/2] = out_narrow[lane];
        for (int byte_index = 0; byte_index < LANE_BYTES / 2; byte_index++) begin
          unique case (out.width)
            SEW_16:  exec_wr.be[8*lane+byte_index] = out_active[4*lane+byte_index];
            SEW_32:  exec_wr.be[8*lane+byte_index] = out_active[2*lane+byte_index/2];
            default: exec_wr.be[8*lane+byte_index] = out_active[lane];
          endcase
        end
      end
    end else begin
      exec_wr.kind  = WR_FULL;
      exec_wr.group = {out.vd, 1'b0} + GROUP_IDX_W'(out_step);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        exec_wr.data[LANE_W*lane+:LANE_W] = out_result[lane];
      end
      for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
        unique case (out.width)
          SEW_8:   exec_wr.be[byte_index] = out_active[byte_index];
          SEW_16:  exec_wr.be[byte_index] = out_active[byte_index/2];
          SEW_32:  exec_wr.be[byte_index] = out_active[byte_index/4];
          default: exec_wr.be[byte_index] = out_active[byte_index/8];
        endcase
      end
    end
  end

  // Write stage and completion

  logic    w_valid_q;
  logic    w_write_q;
  logic    w_final_q;
  logic    w_sat_q;
  logic    sat_run_q;
  wr_req_t w_req_q;
  logic    w_drain;
  logic    w_load;
  logic    w_final;
  logic    write_completes;

  // A step with no active element still passes through here, so completion
  // always follows the last step in order. It is written only when it carries
  // its group's last mark, as a write with every enable off, because the
  // scoreboard marks a group written only on a write with last set.
  assign w_drain = w_valid_q && (!w_write_q || wr_ready_i);
  assign w_free = !w_valid_q || w_drain;
  assign write_completes = w_drain && w_final_q;
  assign w_load = f_advance || e_to_w;
  assign w_final = f_valid_q ? f_final_q : e_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_write_q <= 1'b0;
      w_final_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_load;
      w_write_q <= w_load && (exec_wr.be != '0 || exec_wr.last);
      w_final_q <= w_load && w_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_req_q <= exec_wr;
      w_sat_q <= f_valid_q && step_sat;
    end
  end

  // Steps drain in order, so one running bit collects the saturation of the
  // instruction in the write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_run_q <= 1'b0;
    end else if (w_drain) begin
      sat_run_q <= !w_final_q && (sat_run_q || w_sat_q);
    end
  end

  // A write is marked only on a valid step
  assign wr_valid_o = w_write_q;
  assign wr_o = w_req_q;

  // Completion order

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

  // Completions leave in dispatch order from a queue of their own. An
  // instruction with no active element takes no step, so it is finished at
  // dispatch and leaves once every older one has left. A last step that
  // drains while an older finished slot is leaving is marked finished too and
  // leaves after it.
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
      finished_d[w_req_q.slot] = 1'b1;
      finished_vxsat_d[w_req_q.slot] = sat_run_q || w_sat_q;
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
            (sat_run_q || w_sat_q);
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, vxsat: cpl_vxsat_q, default: '0};

  // Slot occupancy, for the checks below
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

  // Decode fields this unit does not use, and entry fields a stage does not read
  logic unused_fields;
  assign unused_fields = ^{head, exec, late, out, disp_uop.unit, disp_uop.lmul, disp_uop.eew_d, disp_uop.eew_a,
                           disp_uop.mask_dst, disp_uop.vta, disp_uop.vma, disp_uop.rs2,
                           disp_uop.frm, disp_uop.mem, disp_uop.rd_groups, disp_uop.rd_hold,
                           disp_uop.wr_groups, in_opnd.c,
                           in_opnd.ctx[CTX_W-1:CtxDstLast+1]};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxDstLast < CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsIalu, disp_valid_i |-> disp_uop.unit == UNIT_IALU, clk_i, rst_ni)
  `MVU_ASSERT(DispOpKnown, disp_valid_i |-> disp_uop.op <= OP_W'(IALU_NCLIP), clk_i, rst_ni)
  `MVU_ASSERT(DispSlotFree,
              disp_fire |-> !busy_q[disp_i.slot] || (cpl_valid_q && cpl_slot_q == disp_i.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(DispMaskDstAgrees, disp_valid_i |-> disp_uop.mask_dst == disp_entry.mask_dst, clk_i,
              rst_ni)
  `MVU_ASSERT(DispArithNoVstart,
              disp_valid_i && disp_entry.op != IALU_MVNR |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispSourceWidth, disp_valid_i |-> 2'(disp_entry.width) >= 2'(disp_entry.eew_b),
              clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit,
              disp_valid_i && !disp_empty |-> disp_entry.final_step < StepW'(GROUPS_PER_REG * 8),
              clk_i, rst_ni)
  `MVU_ASSERT(DispVectorWidthAgrees,
              disp_valid_i && disp_entry.read_a |-> disp_uop.eew_a == disp_entry.eew_a, clk_i,
              rst_ni)

  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(RqSlotBusy, rq_valid_o |-> busy_q[rq_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OpndSlotBusy, opnd_valid_i |-> busy_q[opnd_i.slot], clk_i, rst_ni)
  `MVU_ASSERT(SkidOnlyWhenHeld, skid_valid_q |-> e_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(WrSlotBusy, wr_valid_o |-> busy_q[wr_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(CplSlotBusy, cpl_valid_o |-> busy_q[cpl_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OrderWithinBusy, 32'(order_count) <= $countones(busy_q), clk_i, rst_ni)
  `MVU_ASSERT(WriteOnValidStep, w_write_q |-> w_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(OrderNeverFull, disp_valid_i |-> order_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(WriteHasEnables, wr_valid_o |-> wr_o.be != '0 || wr_o.last, clk_i, rst_ni)
  `MVU_ASSERT(StepInRange, order_valid |-> step <= head.final_step, clk_i, rst_ni)
  `MVU_ASSERT(CplOrderNeverFull, disp_valid_i |-> cpl_order_push_ready, clk_i, rst_ni)
  `MVU_ASSERT(CplOrderWithinBusy, 32'(cpl_order_count) <= $countones(busy_q), clk_i, rst_ni)
  `MVU_ASSERT(FinishedOnlyBusy, (finished_q & ~busy_q) == '0, clk_i, rst_ni)
  `MVU_ASSERT(
      StepCompletesHead,
      write_completes |-> cpl_order_valid && (cpl_head_finished || w_req_q.slot == cpl_order_slot),
      clk_i, rst_ni)
  `MVU_ASSERT(FinishedNotInSteps, order_valid |-> !finished_q[order_slot], clk_i, rst_ni)
  `MVU_COVER(EmptyWaitsForOlder, cpl_order_valid && !cpl_head_finished && finished_q != '0, clk_i,
             rst_ni)
  `MVU_COVER(StepWaitsForEmpty, write_completes && cpl_head_finished, clk_i, rst_ni)

endmodule
