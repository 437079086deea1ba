// Operand request stepper of the reduction engine
`include "mvu_assert.svh"

module mvu_perm_red_step
  import mvu_pkg::*;
#(
    parameter int unsigned StepW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction start
    input logic load_i,
    input logic any_i,

    // Held instruction
    input logic  [SLOT_W-1:0] slot_i,
    input vsew_e              sew_i,
    input vsew_e              width_i,
    input logic               widen_i,
    input logic               sext_i,
    input logic               vm_i,
    input logic  [VREG_W-1:0] vd_i,
    input logic  [VREG_W-1:0] vs1_i,
    input logic  [VREG_W-1:0] vs2_i,
    input logic  [ StepW-1:0] final_step_i,

    output logic    rq_valid_o,
    input  logic    rq_ready_i,
    output op_req_t rq_o
);

  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);

  function automatic logic [2:0] elem_log(input vsew_e width);
    return 3'(ElemLogMax) - 3'(width);
  endfunction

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
  assign step_final = (step_q == final_step_i);

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    logic [7:0] next_base;
    logic part;

    step_base = ELEM_IDX_W'(step_q) << elem_log(width_i);
    next_base = step_base[7:0] + (8'd1 << elem_log(width_i));
    part = widen_i && step_q[0];

    rq_d = '0;
    rq_d.slot = slot_i;
    rq_d.ctx[StepW-1:0] = step_q;
    rq_d.ctx[CtxFinal] = step_final;

    rq_d.a.valid = (step_q == '0);
    rq_d.a.read = 1'b1;
    rq_d.a.group = {vs1_i, 1'b0};
    rq_d.a.last = 1'b1;
    rq_d.a.eew = width_i;

    // A widening source is read once for two steps
    rq_d.b.valid = 1'b1;
    rq_d.b.read = !part;
    rq_d.b.group = {vs2_i, 1'b0} + GROUP_IDX_W'(step_q >> widen_i);
    rq_d.b.last = part || !widen_i || step_final;
    rq_d.b.eew = sew_i;
    rq_d.b.ratio = {1'b0, widen_i};
    rq_d.b.part = {2'b0, part};
    rq_d.b.sext = sext_i;

    rq_d.mask_valid = !vm_i;
    rq_d.mask_base = step_base;
    rq_d.mask_last = !vm_i && (step_final || next_base == 8'd0);
    rq_d = hold_mask_groups(rq_d);

    rq_d.dst_valid = step_final;
    rq_d.dst_group = {vd_i, 1'b0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      steps_left_q <= 1'b0;
      rq_valid_q <= 1'b0;
    end else begin
      if (load_i) begin
        step_q <= '0;
        steps_left_q <= any_i;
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

  `MVU_ASSERT_INIT(CtxFits, CtxFinal < CTX_W)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT(StepInRange, rq_valid_o |-> rq_o.ctx[StepW-1:0] <= final_step_i, clk_i, rst_ni)

endmodule
