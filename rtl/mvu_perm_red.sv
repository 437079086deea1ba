// Reduction engine of the permutation unit, holding one instruction at a
// time. A stepper requests the vs2 groups in order and every beat is reduced
// as it arrives. Integer beats fold into a 256-bit accumulator at one group
// per cycle, which is then halved down to one element and combined with
// vs1[0]. FP beats are walked one active element per cycle through one
// pipelined adder into interleaved per-slot accumulators, which the fixed
// unordered tree then combines.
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

    // Nothing held or outstanding
    output logic idle_o
);

  // A widening reduction at LMUL 8 spreads 16 source groups over 32 steps
  localparam int unsigned StepW = 5;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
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

  // A reduction with vl 0 completes at dispatch, so dispatch also waits for
  // wr_ready, like every other completion of the unit
  assign disp_ready_o = (state_q == ST_IDLE) && wr_ready_i;
  assign disp_fire = disp_valid_i && disp_ready_o;
  assign disp_empty = (disp_i.uop.vl == '0);

  insn_t insn_q;

  always_ff @(posedge clk_i) begin
    if (disp_fire) insn_q <= disp_insn;
  end

  // Request stepper

  mvu_perm_red_step #(
      .StepW(StepW)
  ) u_step (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (disp_fire),
      .any_i       (!disp_empty),
      .slot_i      (insn_q.slot),
      .sew_i       (insn_q.sew),
      .width_i     (insn_q.width),
      .widen_i     (insn_q.widen),
      .sext_i      (insn_q.op == PERM_WREDSUM),
      .vm_i        (insn_q.vm),
      .vd_i        (insn_q.vd),
      .vs1_i       (insn_q.vs1),
      .vs2_i       (insn_q.vs2),
      .final_step_i(insn_q.final_step),
      .rq_valid_o  (rq_valid_o),
      .rq_ready_i  (rq_ready_i),
      .rq_o        (rq_o)
  );

  // Beat capture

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

  mvu_perm_red_beat #(
      .StepW(StepW)
  ) u_beat (
      .op_i    (insn_q.op),
      .width_i (insn_q.width),
      .fp_i    (insn_q.fp),
      .vm_i    (insn_q.vm),
      .vl_i    (insn_q.vl),
      .step_i  (opnd_i.ctx[StepW-1:0]),
      .mask_i  (opnd_i.mask),
      .data_i  (opnd_i.b),
      .active_o(beat_active),
      .data_o  (beat_data)
  );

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

  // FP element walk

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

  mvu_perm_red_elem #(
      .IndexW(AccW)
  ) u_pick (
      .width_i  (insn_q.width),
      .data_i   (e_data_q),
      .index_i  (pick_index),
      .element_o(pick_raw)
  );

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

  // FP stream end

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

  // Tree walk. Level l adds accumulator u + 2^l into u, where u = node << (l + 1).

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
  logic     [   GROUP_W-1:0] acc;
  logic     [    LANE_W-1:0] acc_low;
  logic     [    LANE_W-1:0] acc_high;
  fadd_op_e                  fadd_op;
  logic                      fadd_valid;
  logic     [    LANE_W-1:0] fadd_result;
  logic     [           4:0] fadd_flags;
  logic     [FADD_TAG_W-1:0] fadd_tag;
  logic     [      AccW-1:0] result_index;

  assign issue_load = x_issue || tree_issue || root_issue;
  assign result_index = AccW'(fadd_tag);
  assign busy_now = fadd_valid ? busy_q & ~(NumAcc'(1) << result_index) : busy_q;

  always_comb begin
    unique case (state_q)
      ST_TREE: issue_index = tree_low;
      ST_ROOT: issue_index = '0;
      default: issue_index = x_index_q;
    endcase
  end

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

  // Integer path. A fold adds the accumulator's upper half to its lower half
  // and puts the upper half of the sum at bit 128, so every level pairs the
  // same positions without a shifter.

  logic [GROUP_W-1:0] alu_b;
  logic [GROUP_W-1:0] alu_result;
  logic               whole_valid;
  logic [GROUP_W-1:0] whole;

  // Only the low half of a fold and the low element of the root are kept, so
  // the rest of b stays on the beat to save muxes
  always_comb begin
    alu_b = e_data_q;
    unique case (state_q)
      ST_FOLD: alu_b[GROUP_W/2-1:0] = acc[GROUP_W-1:GROUP_W/2];
      ST_ROOT: alu_b[LANE_W-1:0] = scalar_q;
      default: ;
    endcase
  end

  mvu_perm_red_alu u_alu (
      .op_i    (insn_q.op),
      .width_i (insn_q.width),
      .a_i     (acc),
      .b_i     (alu_b),
      .result_o(alu_result)
  );

  always_comb begin
    whole_valid = 1'b0;
    whole = alu_result;
    if (!insn_q.fp) begin
      if (state_q == ST_RUN && e_valid_q) begin
        whole_valid = 1'b1;
        if (e_first_q) whole = e_data_q;
      end else if (state_q == ST_ROOT) begin
        whole_valid = 1'b1;
      end else if (state_q == ST_FOLD) begin
        whole_valid = 1'b1;
        unique case (level_q)
          3'd0: whole[GROUP_W/2+:64] = alu_result[64+:64];
          3'd1: whole[GROUP_W/2+:32] = alu_result[32+:32];
          3'd2: whole[GROUP_W/2+:16] = alu_result[16+:16];
          default: whole[GROUP_W/2+:8] = alu_result[8+:8];
        endcase
      end
    end
  end

  // FP element moves

  logic              move_valid;
  logic [  AccW-1:0] move_index;
  logic [LANE_W-1:0] move_value;
  logic              ordered_start;

  assign ordered_start = insn_q.fp && insn_q.ordered && opnd_fire && beat_first;

  always_comb begin
    move_valid = insn_q.fp && (x_move || tree_move || root_move || ordered_start);
    move_index = '0;
    move_value = opnd_i.a[LANE_W-1:0] & width_mask(insn_q.width);
    if (x_move) begin
      move_index = x_index_q;
      move_value = x_value_q;
    end else if (tree_move) begin
      move_index = tree_low;
      move_value = acc_high;
    end else if (root_move) begin
      move_value = is_nan(scalar_q, insn_q.width) &&
          insn_q.op inside {PERM_FREDUSUM, PERM_FWREDUSUM} ? canonical_nan(insn_q.width) : scalar_q;
    end
  end

  mvu_perm_red_acc #(
      .IndexW(AccW)
  ) u_acc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .width_i       (insn_q.width),
      .whole_valid_i (whole_valid),
      .whole_i       (whole),
      .result_valid_i(fadd_valid),
      .result_index_i(result_index),
      .result_i      (fadd_result),
      .move_valid_i  (move_valid),
      .move_index_i  (move_index),
      .move_i        (move_value),
      .low_index_i   (issue_index),
      .low_o         (acc_low),
      .high_index_i  (tree_high),
      .high_o        (acc_high),
      .acc_o         (acc)
  );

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

  // Flags, including a lone signaling vs1[0]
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
    wr_o.data = GROUP_W'(acc[LANE_W-1:0] & width_mask(insn_q.width));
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

  // Unused decode fields
  logic unused_fields;
  assign unused_fields = ^{disp_i.uop.unit, disp_i.uop.lmul, disp_i.uop.eew_d, disp_i.uop.eew_a,
                           disp_i.uop.eew_b, disp_i.uop.mask_dst, disp_i.uop.vstart,
                           disp_i.uop.vta, disp_i.uop.vma, disp_i.uop.src_a, disp_i.uop.scalar,
                           disp_i.uop.rs2, disp_i.uop.vxrm, disp_i.uop.mem, disp_i.uop.rd_groups,
                           disp_i.uop.rd_hold,
                           disp_i.uop.wr_groups, opnd_i.slot, opnd_i.c, opnd_i.a[GROUP_W-1:LANE_W],
                           opnd_i.ctx[CTX_W-1:CtxFinal+1], fadd_tag,
                           beat_active[MASK_STEP_W-1:NumAcc]};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxFinal < CTX_W)
  `MVU_ASSERT_INIT(TagFits, AccW <= FADD_TAG_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsReduction, disp_valid_i |-> disp_i.uop.op <= OP_W'(PERM_FWREDUSUM), clk_i,
              rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_i.uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispFpWidth, disp_valid_i && disp_insn.fp |-> disp_insn.width != SEW_8, clk_i, rst_ni)
  `MVU_ASSERT(DispWideWidth, disp_valid_i && disp_insn.widen |-> disp_i.uop.sew != SEW_64, clk_i,
              rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(OpndOnlyRunning, opnd_valid_i |-> state_q == ST_RUN, clk_i, rst_ni)
  `MVU_ASSERT(OpndOwnSlot, opnd_valid_i |-> opnd_i.slot == insn_q.slot, clk_i, rst_ni)
  `MVU_ASSERT(ResultWasBusy, fadd_valid |-> busy_q[result_index], clk_i, rst_ni)
  `MVU_ASSERT(IssueWasFree, issue_load |-> !busy_now[issue_index], clk_i, rst_ni)
  `MVU_ASSERT(OneIssueSource, $onehot0({x_issue, tree_issue, root_issue}), clk_i, rst_ni)
  `MVU_ASSERT(AdderDrainsBeforeWrite, wr_valid_o |-> busy_q == '0 && !iss_valid_q, clk_i, rst_ni)

endmodule
