// Reduction engine of the permutation unit. It holds one instruction at a
// time. A stepper requests the vs2 groups in order (vs1 with the first, vd
// with the last) and every beat is reduced as it arrives. Integer beats fold
// into a 256-bit accumulator at one group per cycle, which is then halved
// down to one element and combined with vs1[0]. FP beats are walked one
// active element per cycle into per-slot accumulators through one pipelined
// adder, with independent accumulators interleaved in its pipeline, and the
// accumulators are then combined by the fixed unordered tree.
`include "mvu_assert.svh"

module mvu_perm_red
  import mvu_pkg::*;
  import mvu_perm_pkg::*;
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

  // No instruction held and no request, operand or write outstanding
  output logic idle_o
);

  // A widening reduction at LMUL 8 spreads 16 source groups over 32 steps
  localparam int unsigned StepW = 5;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned NumAcc = GROUP_W / 16;
  localparam int unsigned AccW = $clog2(NumAcc);
  localparam int unsigned LevelW = 3;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_RUN   = 3'd1,
    ST_FOLD  = 3'd2,
    ST_TREE  = 3'd3,
    ST_ROOT  = 3'd4,
    ST_WRITE = 3'd5
  } state_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    perm_op_e          op;
    vsew_e             sew;
    vsew_e             width;
    logic              widen;
    logic              fp;
    logic              ordered;
    logic [VL_W-1:0]   vl;
    logic              vm;
    logic [VREG_W-1:0] vd;
    logic [VREG_W-1:0] vs1;
    logic [VREG_W-1:0] vs2;
    frm_e              frm;
    logic [StepW-1:0]  final_step;
  } insn_t;

  // Element of a group at a width, and its replacement
  function automatic logic [LANE_W-1:0] element_of(
      input logic [GROUP_W-1:0] data, input logic [AccW-1:0] index, input vsew_e width);
    unique case (width)
      SEW_16:  return LANE_W'(data[16*index+:16]);
      SEW_32:  return LANE_W'(data[32*index[2:0]+:32]);
      default: return data[64*index[1:0]+:64];
    endcase
  endfunction

  function automatic logic [GROUP_W-1:0] place(input logic [GROUP_W-1:0] data,
                                               input logic [AccW-1:0] index, input vsew_e width,
                                               input logic [LANE_W-1:0] value);
    logic [GROUP_W-1:0] placed;
    placed = data;
    unique case (width)
      SEW_16:  placed[16*index+:16] = value[15:0];
      SEW_32:  placed[32*index[2:0]+:32] = value[31:0];
      default: placed[64*index[1:0]+:64] = value;
    endcase
    return placed;
  endfunction

  // Element j of a beat belongs to lane j / k, slot j mod k (k per lane).
  // Its accumulator is kept at {slot, lane}, so the tree below pairs the
  // lanes first and then the slots, one index bit per level.
  function automatic logic [AccW-1:0] tree_index(input logic [AccW-1:0] element,
                                                 input vsew_e width);
    unique case (width)
      SEW_16:  return {element[1:0], element[3:2]};
      SEW_32:  return {1'b0, element[0], element[2:1]};
      default: return {2'b0, element[1:0]};
    endcase
  endfunction

  function automatic logic [2:0] elem_log(input vsew_e width);
    return 3'(ElemLogMax) - 3'(width);
  endfunction

  function automatic logic [LANE_W-1:0] width_mask(input vsew_e width);
    return ~(LANE_W'('1) << (8 << width));
  endfunction

  // Identity of an integer reduction, for one byte of an element
  function automatic logic [7:0] identity_byte(input perm_op_e op, input logic top);
    unique case (op)
      PERM_REDAND, PERM_REDMINU: return 8'hff;
      PERM_REDMIN: return top ? 8'h7f : 8'hff;
      PERM_REDMAX: return top ? 8'h80 : 8'h00;
      default: return 8'h00;
    endcase
  endfunction

  // Each format reads only its own exponent and fraction bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic is_nan(input logic [LANE_W-1:0] value, input vsew_e width);
    unique case (width)
      SEW_16:  return &value[14:10] && |value[9:0];
      SEW_32:  return &value[30:23] && |value[22:0];
      default: return &value[62:52] && |value[51:0];
    endcase
  endfunction

  function automatic logic is_quiet(input logic [LANE_W-1:0] value, input vsew_e width);
    unique case (width)
      SEW_16:  return value[9];
      SEW_32:  return value[22];
      default: return value[51];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [LANE_W-1:0] canonical_nan(input vsew_e width);
    unique case (width)
      SEW_16:  return LANE_W'(16'h7e00);
      SEW_32:  return LANE_W'(32'h7fc0_0000);
      default: return 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  // Dispatch decode

  insn_t  disp_insn;
  logic   disp_fire;
  logic   disp_empty;
  state_e state_q;
  state_e state_d;

  always_comb begin
    perm_op_e op;
    logic [VL_W:0] rounded_vl;

    op = perm_op_e'(disp_i.uop.op);
    disp_insn = '0;
    disp_insn.slot = disp_i.slot;
    disp_insn.op = op;
    disp_insn.sew = disp_i.uop.sew;
    disp_insn.widen = op inside {PERM_WREDSUMU, PERM_WREDSUM, PERM_FWREDOSUM, PERM_FWREDUSUM};
    disp_insn.width = disp_insn.widen ? vsew_e'(disp_i.uop.sew + 2'd1) : disp_i.uop.sew;
    disp_insn.fp = op >= PERM_FREDOSUM;
    disp_insn.ordered = op inside {PERM_FREDOSUM, PERM_FWREDOSUM};
    disp_insn.vl = disp_i.uop.vl;
    disp_insn.vm = disp_i.uop.vm;
    disp_insn.vd = disp_i.uop.vd;
    disp_insn.vs1 = disp_i.uop.vs1;
    disp_insn.vs2 = disp_i.uop.vs2;
    disp_insn.frm = disp_i.uop.frm;

    rounded_vl = (VL_W + 1)'(disp_i.uop.vl) + (VL_W + 1)'((MAX_GROUP_ELEMS >> disp_insn.width) - 1);
    disp_insn.final_step = StepW'((rounded_vl >> elem_log(disp_insn.width)) - 1'b1);
  end

  assign disp_ready_o = (state_q == ST_IDLE);
  assign disp_fire = disp_valid_i && disp_ready_o;
  assign disp_empty = (disp_i.uop.vl == '0);

  insn_t insn_q;

  always_ff @(posedge clk_i) begin
    if (disp_fire) insn_q <= disp_insn;
  end

  // Request stepper

  logic    [StepW-1:0] step_q;
  logic                steps_left_q;
  logic                rq_valid_q;
  op_req_t             rq_q;
  op_req_t             rq_d;
  logic                rq_load;
  logic                step_issue;
  logic                step_final;

  assign rq_load = !rq_valid_q || rq_ready_i;
  assign step_issue = steps_left_q && rq_load;
  assign step_final = (step_q == insn_q.final_step);

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    logic [7:0] next_base;
    logic part;

    step_base = ELEM_IDX_W'(step_q) << elem_log(insn_q.width);
    next_base = step_base[7:0] + (8'd1 << elem_log(insn_q.width));
    part = insn_q.widen && step_q[0];

    rq_d = '0;
    rq_d.slot = insn_q.slot;
    rq_d.ctx[StepW-1:0] = step_q;
    rq_d.ctx[CtxFinal] = step_final;

    rq_d.a.valid = (step_q == '0);
    rq_d.a.read = 1'b1;
    rq_d.a.group = {insn_q.vs1, 1'b0};
    rq_d.a.last = 1'b1;
    rq_d.a.eew = insn_q.width;

    // A widening source group is read once and spread over two steps
    rq_d.b.valid = 1'b1;
    rq_d.b.read = !part;
    rq_d.b.group = {insn_q.vs2, 1'b0} + GROUP_IDX_W'(step_q >> insn_q.widen);
    rq_d.b.last = part || !insn_q.widen || step_final;
    rq_d.b.eew = insn_q.sew;
    rq_d.b.ratio = {1'b0, insn_q.widen};
    rq_d.b.part = {2'b0, part};
    rq_d.b.sext = (insn_q.op == PERM_WREDSUM);

    rq_d.mask_valid = !insn_q.vm;
    rq_d.mask_base = step_base;
    rq_d.mask_last = !insn_q.vm && (step_final || next_base == 8'd0);

    rq_d.dst_valid = step_final;
    rq_d.dst_group = {insn_q.vd, 1'b0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      steps_left_q <= 1'b0;
      rq_valid_q <= 1'b0;
    end else begin
      if (disp_fire) begin
        step_q <= '0;
        steps_left_q <= !disp_empty;
      end else if (step_issue) begin
        step_q <= step_q + 1'b1;
        steps_left_q <= !step_final;
      end
      if (rq_load) rq_valid_q <= step_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_issue) rq_q <= rq_d;
  end

  assign rq_valid_o = rq_valid_q;
  assign rq_o = rq_q;

  // Beat capture. Integer beats get the identity in every inactive element,
  // FP beats keep their data and a list of the active elements still to go.

  logic                   opnd_fire;
  logic                   beat_first;
  logic [MASK_STEP_W-1:0] beat_active;
  logic [    GROUP_W-1:0] beat_data;
  logic                   e_valid_q;
  logic                   e_first_q;
  logic                   e_final_q;
  logic [    GROUP_W-1:0] e_data_q;
  logic [     NumAcc-1:0] e_pend_q;
  logic [     NumAcc-1:0] e_pend_next;
  logic                   e_consume;

  assign opnd_fire = opnd_valid_i && opnd_ready_o;
  assign opnd_ready_o = !e_valid_q || e_consume;
  assign beat_first = (opnd_i.ctx[StepW-1:0] == '0);

  always_comb begin
    logic [  ELEM_IDX_W:0] step_base;
    logic [ElemCountW-1:0] per_step;
    logic [ElemCountW-1:0] upper;

    per_step  = ElemCountW'(MAX_GROUP_ELEMS >> insn_q.width);
    step_base = (ELEM_IDX_W + 1)'(opnd_i.ctx[StepW-1:0]) << elem_log(insn_q.width);
    if ((ELEM_IDX_W + 1)'(insn_q.vl) <= step_base) begin
      upper = '0;
    end else if ((ELEM_IDX_W + 1)'(insn_q.vl) - step_base >= (ELEM_IDX_W + 1)'(per_step)) begin
      upper = per_step;
    end else begin
      upper = ElemCountW'((ELEM_IDX_W + 1)'(insn_q.vl) - step_base);
    end

    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      beat_active[elem] = (ElemCountW'(elem) < upper) && (insn_q.vm || opnd_i.mask[elem]);
    end

    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      logic top;
      top = ((byte_index + 1) & ((1 << insn_q.width) - 1)) == 0;
      if (!insn_q.fp && !beat_active[byte_index>>insn_q.width]) begin
        beat_data[8*byte_index+:8] = identity_byte(insn_q.op, top);
      end else begin
        beat_data[8*byte_index+:8] = opnd_i.b[8*byte_index+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (opnd_ready_o) begin
      e_valid_q <= opnd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_fire) begin
      e_first_q <= beat_first;
      e_final_q <= opnd_i.ctx[CtxFinal];
      e_data_q  <= beat_data;
      e_pend_q  <= beat_active[NumAcc-1:0];
    end else begin
      e_pend_q <= e_pend_next;
    end
  end

  // vs1[0] arrives with the first beat
  logic [LANE_W-1:0] scalar_q;

  always_ff @(posedge clk_i) begin
    if (opnd_fire && beat_first) scalar_q <= opnd_i.a[LANE_W-1:0] & width_mask(insn_q.width);
  end

  // FP element walk: the lowest active element still to go, widened if need
  // be, moves to the element register each cycle

  logic [  AccW-1:0] pick_index;
  logic              pick_any;
  logic              pick_load;
  logic [LANE_W-1:0] pick_raw;
  logic [LANE_W-1:0] pick_wide;
  logic              pick_invalid;
  logic              x_valid_q;
  logic [  AccW-1:0] x_index_q;
  logic [LANE_W-1:0] x_value_q;
  logic              x_go;
  logic              x_free;
  logic              x_issue;
  logic              x_move;
  logic [NumAcc-1:0] live_q;
  logic [NumAcc-1:0] live_d;
  logic [NumAcc-1:0] busy_q;
  logic [NumAcc-1:0] busy_d;
  logic [NumAcc-1:0] busy_now;

  always_comb begin
    pick_index = '0;
    for (int elem = NumAcc - 1; elem >= 0; elem--) begin
      if (e_pend_q[elem]) pick_index = AccW'(elem);
    end
  end

  assign pick_any = e_valid_q && insn_q.fp && (e_pend_q != '0);
  assign pick_load = pick_any && x_free;
  assign e_pend_next = pick_load ? e_pend_q & ~(NumAcc'(1) << pick_index) : e_pend_q;
  assign e_consume = e_valid_q && (!insn_q.fp || e_pend_next == '0);
  assign pick_raw = element_of(e_data_q, pick_index, insn_q.width);

  mvu_perm_fwiden u_fwiden (
      .fmt_i    (insn_q.sew),
      .value_i  (pick_raw),
      .value_o  (pick_wide),
      .invalid_o(pick_invalid)
  );

  assign x_go = x_valid_q && !busy_now[x_index_q];
  assign x_free = !x_valid_q || x_go;
  assign x_issue = x_go && live_q[x_index_q];
  assign x_move = x_go && !live_q[x_index_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
    end else if (x_free) begin
      x_valid_q <= pick_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) begin
      x_index_q <= insn_q.ordered ? '0 : tree_index(pick_index, insn_q.width);
      x_value_q <= insn_q.widen ? pick_wide : pick_raw;
    end
  end

  // FP stream end: the final beat has been walked and the adder is empty

  logic stream_end_q;
  logic stream_drained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_end_q <= 1'b0;
    end else if (disp_fire) begin
      stream_end_q <= 1'b0;
    end else if (e_consume && e_final_q && insn_q.fp) begin
      stream_end_q <= 1'b1;
    end
  end

  assign stream_drained = stream_end_q && !e_valid_q && !x_valid_q && (busy_now == '0);

  // Tree walk: level l adds accumulator u = node << (l + 1) and u + 2^l into u

  logic [LevelW-1:0] level_q;
  logic [  AccW-1:0] node_q;
  logic [LevelW-1:0] level_count;
  logic              level_end;
  logic [  AccW-1:0] tree_low;
  logic [  AccW-1:0] tree_high;
  logic              tree_go;
  logic              tree_issue;
  logic              tree_move;
  logic              fold_go;
  logic              root_sent_q;
  logic              root_go;
  logic              root_issue;
  logic              root_move;
  logic              root_invalid;

  assign level_count = elem_log(insn_q.width);
  assign level_end = (node_q == AccW'((4'd1 << (level_count - level_q - 1'b1)) - 4'd1));
  assign tree_low = node_q << (level_q + 1'b1);
  assign tree_high = tree_low | (AccW'(1) << level_q);

  assign tree_go = (state_q == ST_TREE) && !busy_now[tree_low] && !busy_now[tree_high];
  assign tree_issue = tree_go && live_q[tree_low] && live_q[tree_high];
  assign tree_move = tree_go && !live_q[tree_low] && live_q[tree_high];
  assign fold_go = (state_q == ST_FOLD);

  // The scalar is added last. With no active element the unordered sums
  // return it canonicalized, min and max return it unchanged.
  assign root_go = (state_q == ST_ROOT) && insn_q.fp && !root_sent_q && (busy_now == '0);
  assign root_issue = root_go && live_q[0];
  assign root_move = root_go && !live_q[0];
  assign root_invalid = root_move && insn_q.op inside {PERM_FREDUSUM, PERM_FWREDUSUM} && is_nan(
      scalar_q, insn_q.width
  ) && !is_quiet(
      scalar_q, insn_q.width
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      node_q <= '0;
      root_sent_q <= 1'b0;
    end else begin
      if (state_q != state_d) begin
        level_q <= '0;
        node_q  <= '0;
      end else if (fold_go) begin
        level_q <= level_q + 1'b1;
      end else if (tree_go) begin
        node_q <= level_end ? '0 : node_q + 1'b1;
        if (level_end) level_q <= level_q + 1'b1;
      end
      if (disp_fire) root_sent_q <= 1'b0;
      else if (root_go) root_sent_q <= 1'b1;
    end
  end

  // Adder issue register

  logic                      issue_load;
  logic     [      AccW-1:0] issue_index;
  logic     [    LANE_W-1:0] issue_b;
  logic                      iss_valid_q;
  logic     [      AccW-1:0] iss_tag_q;
  logic     [    LANE_W-1:0] iss_a_q;
  logic     [    LANE_W-1:0] iss_b_q;
  logic     [   GROUP_W-1:0] acc_q;
  logic     [   GROUP_W-1:0] acc_d;
  logic     [    LANE_W-1:0] acc_low;
  logic     [    LANE_W-1:0] acc_high;
  fadd_op_e                  fadd_op;
  logic                      fadd_valid;
  logic     [    LANE_W-1:0] fadd_result;
  logic     [           4:0] fadd_flags;
  logic     [FADD_TAG_W-1:0] fadd_tag;
  logic     [      AccW-1:0] result_index;

  assign issue_load = x_issue || tree_issue || root_issue;

  always_comb begin
    unique case (state_q)
      ST_TREE: issue_index = tree_low;
      ST_ROOT: issue_index = '0;
      default: issue_index = x_index_q;
    endcase
  end

  // An adder result is seen by its readers in the cycle it arrives, which
  // saves a cycle on every dependent add of an ordered sum
  logic [GROUP_W-1:0] acc_now;

  assign result_index = AccW'(fadd_tag);
  assign acc_now = fadd_valid ? place(acc_q, result_index, insn_q.width, fadd_result) : acc_q;
  assign busy_now = fadd_valid ? busy_q & ~(NumAcc'(1) << result_index) : busy_q;
  assign acc_low = element_of(acc_now, issue_index, insn_q.width);
  assign acc_high = element_of(acc_now, tree_high, insn_q.width);

  always_comb begin
    unique case (state_q)
      ST_TREE: issue_b = acc_high;
      ST_ROOT: issue_b = scalar_q;
      default: issue_b = x_value_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= issue_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      iss_tag_q <= issue_index;
      iss_a_q   <= acc_low;
      iss_b_q   <= issue_b;
    end
  end

  always_comb begin
    unique case (insn_q.op)
      PERM_FREDMIN: fadd_op = FADD_MIN;
      PERM_FREDMAX: fadd_op = FADD_MAX;
      default: fadd_op = FADD_ADD;
    endcase
  end

  mvu_perm_fadd u_fadd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (iss_valid_q),
      .op_i    (fadd_op),
      .fmt_i   (insn_q.width),
      .frm_i   (insn_q.frm),
      .a_i     (iss_a_q),
      .b_i     (iss_b_q),
      .tag_i   (FADD_TAG_W'(iss_tag_q)),
      .valid_o (fadd_valid),
      .result_o(fadd_result),
      .flags_o (fadd_flags),
      .tag_o   (fadd_tag)
  );

  // Accumulators. The integer path works on the whole group, the FP path on
  // one element per write port (moves and adder results).

  logic [GROUP_W-1:0] alu_b;
  logic [GROUP_W-1:0] alu_result;

  always_comb begin
    unique case (state_q)
      ST_FOLD: alu_b = acc_q >> (GROUP_W / 2 >> level_q);
      ST_ROOT: alu_b = GROUP_W'(scalar_q);
      default: alu_b = e_data_q;
    endcase
  end

  mvu_perm_red_alu u_alu (
      .op_i    (insn_q.op),
      .width_i (insn_q.width),
      .a_i     (acc_q),
      .b_i     (alu_b),
      .result_o(alu_result)
  );

  always_comb begin
    acc_d = acc_now;
    if (!insn_q.fp) begin
      if (state_q == ST_RUN && e_valid_q) acc_d = e_first_q ? e_data_q : alu_result;
      else if (state_q == ST_FOLD || state_q == ST_ROOT) acc_d = alu_result;
    end else begin
      if (x_move) acc_d = place(acc_d, x_index_q, insn_q.width, x_value_q);
      if (tree_move) acc_d = place(acc_d, tree_low, insn_q.width, acc_high);
      if (root_move) begin
        acc_d = place(
          acc_d,
          '0,
          insn_q.width,
          is_nan(
            scalar_q, insn_q.width
          ) && insn_q.op inside {PERM_FREDUSUM, PERM_FWREDUSUM} ? canonical_nan(
            insn_q.width) : scalar_q
        );
      end
      // The ordered sums start from vs1[0]
      if (opnd_fire && beat_first && insn_q.ordered) begin
        acc_d = place(acc_d, '0, insn_q.width, opnd_i.a[LANE_W-1:0] & width_mask(insn_q.width));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  always_comb begin
    live_d = live_q;
    busy_d = busy_now;
    if (issue_load) busy_d[issue_index] = 1'b1;
    if (x_move) live_d[x_index_q] = 1'b1;
    if (tree_issue) live_d[tree_high] = 1'b0;
    if (tree_move) begin
      live_d[tree_low]  = 1'b1;
      live_d[tree_high] = 1'b0;
    end
    if (opnd_fire && beat_first && insn_q.ordered) live_d[0] = 1'b1;
    if (disp_fire) begin
      live_d = '0;
      busy_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      busy_q <= '0;
    end else begin
      live_q <= live_d;
      busy_q <= busy_d;
    end
  end

  // Flags: adder results, widened signaling NaNs and a lone signaling vs1[0]
  logic [4:0] fflags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fflags_q <= '0;
    end else if (disp_fire) begin
      fflags_q <= '0;
    end else begin
      if (fadd_valid) fflags_q <= fflags_q | fadd_flags;
      if (pick_load && insn_q.widen && pick_invalid) fflags_q[4] <= 1'b1;
      if (root_invalid) fflags_q[4] <= 1'b1;
    end
  end

  // Control

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE:  if (disp_fire && !disp_empty) state_d = ST_RUN;
      ST_RUN: begin
        if (!insn_q.fp && e_valid_q && e_final_q) state_d = ST_FOLD;
        if (insn_q.fp && stream_drained) state_d = insn_q.ordered ? ST_WRITE : ST_TREE;
      end
      ST_FOLD:  if (level_q == level_count - 1'b1) state_d = ST_ROOT;
      ST_TREE:  if (tree_go && level_end && level_q == level_count - 1'b1) state_d = ST_ROOT;
      ST_ROOT:  if (!insn_q.fp || (root_sent_q && busy_now == '0)) state_d = ST_WRITE;
      ST_WRITE: if (wr_ready_i) state_d = ST_IDLE;
      default:  state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= ST_IDLE;
    else state_q <= state_d;
  end

  // Write of vd[0] and completion

  logic [LANE_BYTES-1:0] result_bytes;

  assign result_bytes = ~(LANE_BYTES'('1) << (4'd1 << insn_q.width));

  always_comb begin
    wr_o = '0;
    wr_o.slot = insn_q.slot;
    wr_o.group = {insn_q.vd, 1'b0};
    wr_o.kind = WR_FULL;
    wr_o.data = GROUP_W'(acc_q[LANE_W-1:0] & width_mask(insn_q.width));
    wr_o.be = GROUP_BYTES'(result_bytes);
    wr_o.last = 1'b1;
  end

  assign wr_valid_o = (state_q == ST_WRITE);

  logic              cpl_valid_q;
  logic [SLOT_W-1:0] cpl_slot_q;
  logic [       4:0] cpl_fflags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      cpl_slot_q   <= '0;
      cpl_fflags_q <= '0;
    end else begin
      cpl_valid_q <= (wr_valid_o && wr_ready_i) || (disp_fire && disp_empty);
      if (disp_fire && disp_empty) begin
        cpl_slot_q   <= disp_i.slot;
        cpl_fflags_q <= '0;
      end else if (wr_valid_o && wr_ready_i) begin
        cpl_slot_q   <= insn_q.slot;
        cpl_fflags_q <= fflags_q;
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, fflags: cpl_fflags_q, default: '0};
  assign idle_o = (state_q == ST_IDLE) && !cpl_valid_q;

  // Decode fields this engine does not use
  logic unused_fields;
  assign unused_fields = ^{disp_i.uop.unit, disp_i.uop.lmul, disp_i.uop.eew_d, disp_i.uop.eew_a,
                           disp_i.uop.eew_b, disp_i.uop.mask_dst, disp_i.uop.vstart,
                           disp_i.uop.vta, disp_i.uop.vma, disp_i.uop.src_a, disp_i.uop.scalar,
                           disp_i.uop.rs2, disp_i.uop.vxrm, disp_i.uop.mem, disp_i.uop.rd_groups,
                           disp_i.uop.wr_groups, opnd_i.slot, opnd_i.c, opnd_i.a[GROUP_W-1:LANE_W],
                           opnd_i.ctx[CTX_W-1:CtxFinal+1], fadd_tag};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxFinal < CTX_W)
  `MVU_ASSERT_INIT(TagFits, AccW <= FADD_TAG_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsReduction, disp_valid_i |-> disp_i.uop.op <= OP_W'(PERM_FWREDUSUM), clk_i,
              rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_i.uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispFpWidth, disp_valid_i && disp_insn.fp |-> disp_insn.width != SEW_8, clk_i, rst_ni)
  `MVU_ASSERT(DispWideWidth, disp_valid_i && disp_insn.widen |-> disp_i.uop.sew != SEW_64, clk_i,
              rst_ni)
  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(OpndOnlyRunning, opnd_valid_i |-> state_q == ST_RUN, clk_i, rst_ni)
  `MVU_ASSERT(OpndOwnSlot, opnd_valid_i |-> opnd_i.slot == insn_q.slot, clk_i, rst_ni)
  `MVU_ASSERT(ResultWasBusy, fadd_valid |-> busy_q[result_index], clk_i, rst_ni)
  `MVU_ASSERT(IssueWasFree, issue_load |-> !busy_now[issue_index], clk_i, rst_ni)
  `MVU_ASSERT(OneIssueSource, $onehot0({x_issue, tree_issue, root_issue}), clk_i, rst_ni)
  `MVU_ASSERT(AdderDrainsBeforeWrite, wr_valid_o |-> busy_q == '0 && !iss_valid_q, clk_i, rst_ni)

endmodule
