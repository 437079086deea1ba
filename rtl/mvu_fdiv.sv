// FP divide, square root, conversion, estimate, compare, classify, min/max
// and sign-injection unit. A stepper walks each instruction group by group
// with one operand request per step, like the integer ALU. Operand groups
// then pass a capture stage, three element stages in four lanes of slices
// and a write stage at one group per cycle. A divide or square root group
// waits in the capture stage while the lane iterators work on it, which
// holds the later groups behind it in order.
`include "mvu_assert.svh"

module mvu_fdiv
  import mvu_pkg::*;
  import mvu_fdiv_pkg::*;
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

  // At most 16 groups per instruction
  localparam int unsigned StepW = 5;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned CtxDstLast = StepW + 1;
  localparam int unsigned MaskBitsPerGroup = GROUP_W;
  localparam int unsigned NumSlices = 4;
  localparam int unsigned MaxElems = GROUP_W / 16;

  typedef struct packed {
    cfg_t              cfg;
    vsew_e             eew_b;
    logic              sext_b;
    logic              read_a;
    logic              scalar_a;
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
    fdiv_op_e op;
    logic widen;
    logic narrow;
    logic signed_int;
    vsew_e width;
    vsew_e sew;
    logic [ElemCountW-1:0] per_step;
    logic [VL_W:0] rounded_vl;
    logic [VL_W:0] end_step;
    cfg_t cfg;

    op = fdiv_op_e'(disp_uop.op);
    sew = disp_uop.sew;
    widen = op inside {FDIV_WCVT_XU_F, FDIV_WCVT_X_F, FDIV_WCVT_RTZ_XU_F, FDIV_WCVT_RTZ_X_F,
        FDIV_WCVT_F_XU, FDIV_WCVT_F_X, FDIV_WCVT_F_F};
    narrow = op inside {FDIV_NCVT_XU_F, FDIV_NCVT_X_F, FDIV_NCVT_RTZ_XU_F, FDIV_NCVT_RTZ_X_F,
        FDIV_NCVT_F_XU, FDIV_NCVT_F_X, FDIV_NCVT_F_F, FDIV_NCVT_ROD_F_F};
    signed_int = op inside {FDIV_CVT_X_F, FDIV_CVT_RTZ_X_F, FDIV_CVT_F_X, FDIV_WCVT_X_F,
        FDIV_WCVT_RTZ_X_F, FDIV_WCVT_F_X, FDIV_NCVT_X_F, FDIV_NCVT_RTZ_X_F, FDIV_NCVT_F_X};
    width = (widen || narrow) ? vsew_e'(sew + 2'd1) : sew;

    cfg = '0;
    cfg.op = op;
    cfg.width = width;
    cfg.narrow = narrow;
    cfg.src = '{is_int: 1'b0, is_signed: 1'b0, size: width};
    cfg.dst = '{is_int: 1'b0, is_signed: 1'b0, size: width};
    unique case (op)
      FDIV_DIV, FDIV_RDIV, FDIV_SQRT: cfg.kind = KIND_DIV;
      FDIV_REC7, FDIV_RSQRT7: cfg.kind = KIND_EST;
      FDIV_MIN, FDIV_MAX: cfg.kind = KIND_MINMAX;
      FDIV_SGNJ, FDIV_SGNJN, FDIV_SGNJX: cfg.kind = KIND_SGNJ;
      FDIV_MFEQ, FDIV_MFNE, FDIV_MFLT, FDIV_MFLE, FDIV_MFGT, FDIV_MFGE: cfg.kind = KIND_CMP;
      FDIV_CLASS: cfg.kind = KIND_CLASSIFY;
      default: cfg.kind = KIND_CVT;
    endcase
    cfg.mask_dst = (cfg.kind == KIND_CMP);

    // Conversion sides
    unique case (op)
      FDIV_CVT_XU_F, FDIV_CVT_X_F, FDIV_CVT_RTZ_XU_F, FDIV_CVT_RTZ_X_F: begin
        cfg.dst = '{is_int: 1'b1, is_signed: signed_int, size: width};
      end
      FDIV_CVT_F_XU, FDIV_CVT_F_X, FDIV_WCVT_F_XU, FDIV_WCVT_F_X: begin
        cfg.src = '{is_int: 1'b1, is_signed: signed_int, size: width};
      end
      FDIV_WCVT_XU_F, FDIV_WCVT_X_F, FDIV_WCVT_RTZ_XU_F, FDIV_WCVT_RTZ_X_F: begin
        cfg.src = '{is_int: 1'b0, is_signed: 1'b0, size: sew};
        cfg.dst = '{is_int: 1'b1, is_signed: signed_int, size: width};
      end
      FDIV_WCVT_F_F: cfg.src = '{is_int: 1'b0, is_signed: 1'b0, size: sew};
      FDIV_NCVT_XU_F, FDIV_NCVT_X_F, FDIV_NCVT_RTZ_XU_F, FDIV_NCVT_RTZ_X_F: begin
        cfg.dst = '{is_int: 1'b1, is_signed: signed_int, size: sew};
      end
      FDIV_NCVT_F_XU, FDIV_NCVT_F_X: begin
        cfg.src = '{is_int: 1'b1, is_signed: signed_int, size: width};
        cfg.dst = '{is_int: 1'b0, is_signed: 1'b0, size: sew};
      end
      FDIV_NCVT_F_F, FDIV_NCVT_ROD_F_F: cfg.dst = '{is_int: 1'b0, is_signed: 1'b0, size: sew};
      default: ;
    endcase

    if (op inside {FDIV_CVT_RTZ_XU_F, FDIV_CVT_RTZ_X_F, FDIV_WCVT_RTZ_XU_F, FDIV_WCVT_RTZ_X_F,
                   FDIV_NCVT_RTZ_XU_F, FDIV_NCVT_RTZ_X_F}) begin
      cfg.rm = FRM_RTZ;
    end else if (op == FDIV_NCVT_ROD_F_F) begin
      cfg.rm = RM_ODD;
    end else begin
      cfg.rm = disp_uop.frm;
    end

    disp_entry = '0;
    disp_entry.cfg = cfg;
    disp_entry.eew_b = widen ? sew : width;
    disp_entry.sext_b = (op == FDIV_WCVT_F_X);
    disp_entry.read_a = (disp_uop.src_a == SRC_VEC);
    disp_entry.scalar_a = (disp_uop.src_a == SRC_SCALAR);
    disp_entry.mask_read = !disp_uop.vm;
    disp_entry.vl = disp_uop.vl;
    disp_empty = (disp_uop.vl == '0);

    per_step = ElemCountW'(MAX_GROUP_ELEMS) >> width;
    rounded_vl = (VL_W + 1)'(disp_uop.vl) + (VL_W + 1)'(per_step - 1'b1);
    end_step = rounded_vl >> elem_log(width);
    disp_entry.final_step = StepW'(end_step - 1'b1);

    disp_entry.vd = disp_uop.vd;
    disp_entry.vs1 = disp_uop.vs1;
    disp_entry.vs2 = disp_uop.vs2;
    unique case (width)
      SEW_16:  disp_entry.scalar = {4{disp_uop.scalar[15:0]}};
      SEW_32:  disp_entry.scalar = {2{disp_uop.scalar[31:0]}};
      default: disp_entry.scalar = disp_uop.scalar;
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
    vsew_e width;

    head = table_q[order_slot];
    width = head.cfg.width;
    step = head_fresh_q ? '0 : step_q;
    step_final = (step == head.final_step);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = order_valid && rq_load;
    order_pop = step_issue && step_final;

    step_base = ELEM_IDX_W'(step) << elem_log(width);
    next_base = step_base[7:0] + (8'd1 << elem_log(width));
    boundary = (next_base == 8'd0);

    rq_d = '0;
    rq_d.slot = order_slot;
    rq_d.a =
        source_select(head.read_a, head.vs1, width, width, step, head_fresh_q, step_final, 1'b0);
    rq_d.b = source_select(1'b1, head.vs2, head.eew_b, width, step, head_fresh_q, step_final,
                           head.sext_b);
    rq_d.mask_valid = head.mask_read;
    rq_d.mask_base = step_base;
    rq_d.mask_last = head.mask_read && (step_final || boundary);
    rq_d = hold_mask_groups(rq_d);
    rq_d.dst_valid = 1'b1;

    rq_d.ctx[StepW-1:0] = step;
    rq_d.ctx[CtxFinal] = step_final;
    if (head.cfg.mask_dst) begin
      rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(step_base >> $clog2(MaskBitsPerGroup));
      rq_d.ctx[CtxDstLast] = step_final || boundary;
    end else if (head.cfg.narrow) begin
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

  // Stage control

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [StepW-1:0]    step;
    logic                final_step;
    logic                dst_last;
    logic [MaxElems-1:0] active;
    cfg_t                cfg;
  } ctrl_t;

  ctrl_t s1_q;
  ctrl_t s2_q;
  ctrl_t s3_q;
  ctrl_t s1_d;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;

  logic s0_valid_q;
  logic s0_move;
  logic s0_free;
  logic s1_free;
  logic s2_free;
  logic s3_free;
  logic w_free;
  logic w_drain;
  logic iter_started_q;
  logic iter_start;
  logic iter_done;
  logic [NUM_LANES-1:0] lane_done;
  logic s0_is_div;

  assign s3_free = !s3_valid_q || w_free;
  assign s2_free = !s2_valid_q || s3_free;
  assign s1_free = !s1_valid_q || s2_free;
  assign iter_done = &lane_done;
  assign s0_move = s0_valid_q && s1_free && (!s0_is_div || (iter_started_q && iter_done));
  assign s0_free = !s0_valid_q || s0_move;
  assign iter_start = s0_valid_q && s0_is_div && !iter_started_q;

  // Capture stage

  logic   [     SLOT_W-1:0] s0_slot_q;
  logic   [      StepW-1:0] s0_step_q;
  logic                     s0_final_q;
  logic                     s0_dst_last_q;
  logic   [    GROUP_W-1:0] s0_a_q;
  logic   [    GROUP_W-1:0] s0_b_q;
  logic   [MASK_STEP_W-1:0] s0_mask_q;
  cfg_t                     s0_cfg_q;
  entry_t                   exec0;
  entry_t                   capture;
  logic                     skid_valid_q;
  opnd_t                    skid_q;
  logic                     in_valid;
  opnd_t                    in_opnd;

  // Drive the operand ready from the skid register because the stall behind
  // it reaches back from the register file's write ready and the lane
  // iterators
  assign opnd_ready_o = !skid_valid_q;
  assign in_valid = skid_valid_q || opnd_valid_i;
  assign in_opnd = skid_valid_q ? skid_q : opnd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= in_valid && !s0_free;
    end
  end

  // The skid takes the selected operand every cycle, which holds it while
  // full and shares the select with the stage behind it
  always_ff @(posedge clk_i) begin
    skid_q <= in_opnd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      iter_started_q <= 1'b0;
    end else begin
      if (s0_free) begin
        s0_valid_q <= in_valid;
      end
      if (s0_move) begin
        iter_started_q <= 1'b0;
      end else if (iter_start) begin
        iter_started_q <= 1'b1;
      end
    end
  end

  // Take the scalar and the configuration at capture to keep the slot table
  // read off the paths into the lanes
  assign capture = table_q[in_opnd.slot];

  always_ff @(posedge clk_i) begin
    if (in_valid && s0_free) begin
      s0_slot_q <= in_opnd.slot;
      s0_cfg_q <= capture.cfg;
      s0_step_q <= in_opnd.ctx[StepW-1:0];
      s0_final_q <= in_opnd.ctx[CtxFinal];
      s0_dst_last_q <= in_opnd.ctx[CtxDstLast];
      s0_a_q <= capture.scalar_a ? {NUM_LANES{capture.scalar}} : in_opnd.a;
      s0_b_q <= in_opnd.b;
      s0_mask_q <= in_opnd.mask;
    end
  end

  assign exec0 = table_q[s0_slot_q];
  assign s0_is_div = (s0_cfg_q.kind == KIND_DIV);

  // Active elements of the step
  always_comb begin
    logic [  ELEM_IDX_W:0] step_base;
    logic [ElemCountW-1:0] per_step;
    logic [ElemCountW-1:0] upper;

    per_step  = ElemCountW'(MAX_GROUP_ELEMS) >> s0_cfg_q.width;
    step_base = (ELEM_IDX_W + 1)'(s0_step_q) << elem_log(s0_cfg_q.width);
    if ((ELEM_IDX_W + 1)'(exec0.vl) - step_base >= (ELEM_IDX_W + 1)'(per_step)) begin
      upper = per_step;
    end else begin
      upper = ElemCountW'((ELEM_IDX_W + 1)'(exec0.vl) - step_base);
    end

    s1_d = '0;
    s1_d.slot = s0_slot_q;
    s1_d.step = s0_step_q;
    s1_d.final_step = s0_final_q;
    s1_d.dst_last = s0_dst_last_q;
    s1_d.cfg = s0_cfg_q;
    for (int elem = 0; elem < MaxElems; elem++) begin
      s1_d.active[elem] = (ElemCountW'(elem) < upper) && (!exec0.mask_read || s0_mask_q[elem]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid_q <= s0_move;
      end
      if (s2_free) begin
        s2_valid_q <= s1_valid_q;
      end
      if (s3_free) begin
        s3_valid_q <= s2_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_move) begin
      s1_q <= s1_d;
    end
    if (s1_valid_q && s2_free) begin
      s2_q <= s1_q;
    end
    if (s2_valid_q && s3_free) begin
      s3_q <= s2_q;
    end
  end

  // Lanes

  logic [LANE_W-1:0] lane_result[NUM_LANES][NumSlices];
  logic [       4:0] lane_flags [NUM_LANES][NumSlices];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    mvu_fdiv_lane u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .s1_load_i   (s0_move),
        .s2_load_i   (s1_valid_q && s2_free),
        .s3_load_i   (s2_valid_q && s3_free),
        .cfg0_i      (s0_cfg_q),
        .cfg1_i      (s1_q.cfg),
        .cfg2_i      (s2_q.cfg),
        .a_i         (s0_a_q[LANE_W*lane+:LANE_W]),
        .b_i         (s0_b_q[LANE_W*lane+:LANE_W]),
        .iter_start_i(iter_start),
        .iter_done_o (lane_done[lane]),
        .result_o    (lane_result[lane]),
        .flags_o     (lane_flags[lane])
    );
  end

  // Stage 3 write request

  cfg_t          cfg3;
  logic    [4:0] elem_flags [MaxElems];
  logic    [0:0] elem_bit   [MaxElems];
  wr_req_t       exec_wr;
  logic    [4:0] step_flags;

  assign cfg3 = s3_q.cfg;

  always_comb begin
    for (int elem = 0; elem < MaxElems; elem++) begin
      unique case (cfg3.width)
        SEW_16: begin
          elem_flags[elem] = lane_flags[elem/4][elem%4];
          elem_bit[elem]   = lane_result[elem/4][elem%4][0];
        end
        SEW_32: begin
          elem_flags[elem] = (elem < 8) ? lane_flags[elem/2][elem%2] : 5'd0;
          elem_bit[elem]   = (elem < 8) ? lane_result[elem/2][elem%2][0] : 1'b0;
        end
        default: begin
          elem_flags[elem] = (elem < 4) ? lane_flags[elem][0] : 5'd0;
          elem_bit[elem]   = (elem < 4) ? lane_result[elem][0][0] : 1'b0;
        end
      endcase
    end

    step_flags = '0;
    for (int elem = 0; elem < MaxElems; elem++) begin
      if (s3_q.active[elem]) begin
        step_flags |= elem_flags[elem];
      end
    end
  end

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    step_base = ELEM_IDX_W'(s3_q.step) << elem_log(cfg3.width);

    exec_wr = '0;
    exec_wr.slot = s3_q.slot;
    exec_wr.last = s3_q.dst_last;

    if (cfg3.mask_dst) begin
      exec_wr.kind = WR_MASK;
      exec_wr.group = {table_q[s3_q.slot].vd, 1'b0} +
          GROUP_IDX_W'(step_base >> $clog2(MaskBitsPerGroup));
      exec_wr.bit_offset = step_base[7:0];
      for (int elem = 0; elem < MaxElems; elem++) begin
        exec_wr.data[elem] = elem_bit[elem][0];
        exec_wr.be[elem]   = s3_q.active[elem];
      end
    end else if (cfg3.narrow) begin
      exec_wr.kind  = WR_NARROW;
      exec_wr.group = {table_q[s3_q.slot].vd, 1'b0} + GROUP_IDX_W'(s3_q.step >> 1);
      exec_wr.half  = s3_q.step[0];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        unique case (cfg3.width)
          SEW_16: begin
            for (int slice = 0; slice < 4; slice++) begin
              exec_wr.data[LANE_W*lane+8*slice+:8] = lane_result[lane][slice][7:0];
              exec_wr.be[8*lane+slice] = s3_q.active[4*lane+slice];
            end
          end
          SEW_32: begin
            for (int slice = 0; slice < 2; slice++) begin
              exec_wr.data[LANE_W*lane+16*slice+:16] = lane_result[lane][slice][15:0];
              exec_wr.be[8*lane+2*slice+:2] = {2{s3_q.active[2*lane+slice]}};
            end
          end
          default: begin
            exec_wr.data[LANE_W*lane+:32] = lane_result[lane][0][31:0];
            exec_wr.be[8*lane+:4] = {4{s3_q.active[lane]}};
          end
        endcase
      end
    end else begin
      exec_wr.kind  = WR_FULL;
      exec_wr.group = {table_q[s3_q.slot].vd, 1'b0} + GROUP_IDX_W'(s3_q.step);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        unique case (cfg3.width)
          SEW_16: begin
            for (int slice = 0; slice < 4; slice++) begin
              exec_wr.data[LANE_W*lane+16*slice+:16] = lane_result[lane][slice][15:0];
              exec_wr.be[8*lane+2*slice+:2] = {2{s3_q.active[4*lane+slice]}};
            end
          end
          SEW_32: begin
            for (int slice = 0; slice < 2; slice++) begin
              exec_wr.data[LANE_W*lane+32*slice+:32] = lane_result[lane][slice][31:0];
              exec_wr.be[8*lane+4*slice+:4] = {4{s3_q.active[2*lane+slice]}};
            end
          end
          default: begin
            exec_wr.data[LANE_W*lane+:LANE_W] = lane_result[lane][0];
            exec_wr.be[8*lane+:8] = {8{s3_q.active[lane]}};
          end
        endcase
      end
    end
  end

  // Write stage and completion

  logic                   w_valid_q;
  logic                   w_write_q;
  logic                   w_final_q;
  wr_req_t                w_req_q;
  logic    [         4:0] w_flags_q;
  logic    [MaxElems-1:0] w_active_q;
  logic    [         4:0] w_elem_flags_q  [MaxElems];
  logic    [         4:0] flags_acc_q;
  logic                   write_completes;

  // A step with no active element still passes, so completion follows the
  // last step in order. It is written only when it carries its group's last
  // mark, as a write with every enable off, because the scoreboard marks a
  // group written only on a write with last set.
  assign w_drain = w_valid_q && (!w_write_q || wr_ready_i);
  assign w_free = !w_valid_q || w_drain;
  assign write_completes = w_drain && w_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q   <= 1'b0;
      w_write_q   <= 1'b0;
      w_final_q   <= 1'b0;
      flags_acc_q <= '0;
    end else begin
      if (w_free) begin
        w_valid_q <= s3_valid_q;
        w_write_q <= s3_valid_q && (exec_wr.be != '0 || exec_wr.last);
        w_final_q <= s3_valid_q && s3_q.final_step;
      end
      if (w_drain) begin
        flags_acc_q <= w_final_q ? 5'd0 : (flags_acc_q | w_flags_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && w_free) begin
      w_req_q <= exec_wr;
      w_flags_q <= step_flags;
      w_active_q <= s3_q.active;
      w_elem_flags_q <= elem_flags;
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
  logic [                    4:0] finished_fflags_q    [NUM_SLOTS];
  logic [                    4:0] finished_fflags_d    [NUM_SLOTS];
  logic                           cpl_valid_q;
  logic [             SLOT_W-1:0] cpl_slot_q;
  logic [                    4:0] cpl_fflags_q;
  cpl_t                           cpl_q;

  // Completions leave in dispatch order from a queue of their own, as in the
  // integer ALU. An instruction with vl 0 takes no step, so it is finished at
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
    finished_fflags_d = finished_fflags_q;
    if (cpl_next) begin
      finished_d[cpl_order_slot] = 1'b0;
    end
    if (write_completes && cpl_head_finished) begin
      finished_d[w_req_q.slot] = 1'b1;
      finished_fflags_d[w_req_q.slot] = flags_acc_q | w_flags_q;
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
            (flags_acc_q | w_flags_q);
      end
    end
  end

  // No saturation and no scalar result in this unit
  always_comb begin
    cpl_q = '0;
    cpl_q.slot = cpl_slot_q;
    cpl_q.fflags = cpl_fflags_q;
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // Slot occupancy, for the checks below
  always_comb begin
    busy_d = busy_q;
    if (cpl_valid_q) begin
      busy_d[cpl_q.slot] = 1'b0;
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

  // Decode fields this unit does not use
  logic unused_fields;
  assign unused_fields = ^{head, cfg3, exec0, capture, w_active_q, w_elem_flags_q[0], disp_uop.unit,
                           disp_uop.lmul, disp_uop.eew_d, disp_uop.eew_a, disp_uop.eew_b,
                           disp_uop.mask_dst, disp_uop.vta, disp_uop.vma, disp_uop.rs2,
                           disp_uop.vxrm, disp_uop.mem, disp_uop.rd_groups, disp_uop.rd_hold,
                           disp_uop.wr_groups,
                           disp_uop.vstart, in_opnd.c, in_opnd.ctx[CTX_W-1:CtxDstLast+1],
                           s0_mask_q[MASK_STEP_W-1:MaxElems]};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxDstLast < CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsFdiv, disp_valid_i |-> disp_uop.unit == UNIT_FDIV, clk_i, rst_ni)
  `MVU_ASSERT(DispOpKnown, disp_valid_i |-> disp_uop.op <= OP_W'(FDIV_NCVT_ROD_F_F), clk_i, rst_ni)
  `MVU_ASSERT(DispSlotFree,
              disp_fire |-> !busy_q[disp_i.slot] || (cpl_valid_q && cpl_q.slot == disp_i.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(DispMaskDstAgrees, disp_valid_i |-> disp_uop.mask_dst == disp_entry.cfg.mask_dst,
              clk_i, rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispFpWidth, disp_valid_i |-> disp_entry.cfg.width != SEW_8, clk_i, rst_ni)
  `MVU_ASSERT(DispSourceWidth, disp_valid_i |-> disp_uop.eew_b == disp_entry.eew_b, clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit,
              disp_valid_i && !disp_empty |-> disp_entry.final_step < StepW'(GROUPS_PER_REG * 8),
              clk_i, rst_ni)

  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(RqSlotBusy, rq_valid_o |-> busy_q[rq_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OpndSlotBusy, opnd_valid_i |-> busy_q[opnd_i.slot], clk_i, rst_ni)
  `MVU_ASSERT(SkidOnlyWhenHeld, skid_valid_q |-> s0_valid_q, clk_i, rst_ni)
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
  `MVU_ASSERT(IterOnlyWhenDiv, iter_started_q |-> s0_valid_q && s0_is_div, clk_i, rst_ni)

endmodule
