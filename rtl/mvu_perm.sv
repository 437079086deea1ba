// Permutation unit with three engines sharing its channels, for reductions,
// data moves and mask operations with the scalar moves. An instruction goes
// to its engine only while the other two are idle, so requests, operands,
// writes and completions stay in program order and the engines' outputs
// merge through an OR. Every port is registered here, and micro-ops and
// operands come in through buffers whose ready is a register.
`include "mvu_assert.svh"

module mvu_perm
  import mvu_pkg::*;
  import mvu_perm_pkg::*;
(
  input logic clk_i,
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

  logic         [NUM_ENGINES-1:0] eng_disp_valid;
  logic         [NUM_ENGINES-1:0] eng_disp_ready;
  logic         [NUM_ENGINES-1:0] eng_rq_valid;
  op_req_t                        eng_rq         [NUM_ENGINES];
  logic         [NUM_ENGINES-1:0] eng_opnd_valid;
  logic         [NUM_ENGINES-1:0] eng_opnd_ready;
  logic         [NUM_ENGINES-1:0] eng_wr_valid;
  wr_req_t                        eng_wr         [NUM_ENGINES];
  logic         [NUM_ENGINES-1:0] eng_cpl_valid;
  cpl_t                           eng_cpl        [NUM_ENGINES];
  logic         [NUM_ENGINES-1:0] eng_idle;

  perm_engine_e                   target;
  logic         [NUM_ENGINES-1:0] target_onehot;
  logic         [NUM_ENGINES-1:0] others_idle;
  perm_engine_e                   owner_q;

  // Dispatch skid
  logic                           disp_held_q;
  disp_t                          disp_skid_q;
  logic                           route_valid;
  disp_t                          route;
  logic                           route_take;

  assign disp_ready_o = !disp_held_q;
  assign route_valid  = disp_held_q || disp_valid_i;

  // Drop the fields no engine reads so the skid register does not hold them.
  // The unit, vstart and mask_dst fields stay for the engines' checks.
  always_comb begin
    route               = disp_held_q ? disp_skid_q : disp_i;
    route.uop.eew_d     = SEW_8;
    route.uop.eew_a     = SEW_8;
    route.uop.eew_b     = SEW_8;
    route.uop.vta       = 1'b0;
    route.uop.vma       = 1'b0;
    route.uop.rs2       = '0;
    route.uop.vxrm      = vxrm_e'(0);
    route.uop.mem       = '0;
    route.uop.rd_groups = '0;
    route.uop.wr_groups = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) disp_held_q <= 1'b0;
    else if (!disp_held_q) disp_held_q <= disp_valid_i && !route_take;
    else if (route_take) disp_held_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!disp_held_q && disp_valid_i && !route_take) disp_skid_q <= disp_i;
  end

  // Dispatch routing
  assign target = engine_of(route.uop.op);
  assign target_onehot = NUM_ENGINES'(1) << target;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      others_idle[engine] = &(eng_idle | (NUM_ENGINES'(1) << engine));
      eng_disp_valid[engine] = route_valid && target_onehot[engine] && others_idle[engine];
    end
  end

  assign route_take = route_valid && |(eng_disp_ready & target_onehot & others_idle);

  // The engine that took the last instruction owns the operand stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owner_q <= ENG_RED;
    else if (route_take) owner_q <= target;
  end

  // Operand buffer of two registers. The engines read the head register to
  // keep the wide operand fanout off the input port, and a beat arriving
  // while the head waits lands in the spare.
  logic  opnd_head_valid_q;
  opnd_t opnd_head_q;
  logic  opnd_spare_valid_q;
  opnd_t opnd_spare_q;
  opnd_t opnd_route;
  logic  opnd_take;
  logic  opnd_head_free;
  logic  opnd_arrive;

  assign opnd_ready_o = !opnd_spare_valid_q;
  assign opnd_arrive  = opnd_valid_i && !opnd_spare_valid_q;

  always_comb begin
    opnd_route   = opnd_head_q;
    opnd_route.c = '0;
  end

  assign eng_opnd_valid = opnd_head_valid_q ? (NUM_ENGINES'(1) << owner_q) : '0;
  assign opnd_take = opnd_head_valid_q && eng_opnd_ready[owner_q];
  assign opnd_head_free = !opnd_head_valid_q || opnd_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_head_valid_q  <= 1'b0;
      opnd_spare_valid_q <= 1'b0;
    end else if (opnd_head_free) begin
      opnd_head_valid_q  <= opnd_spare_valid_q || opnd_arrive;
      opnd_spare_valid_q <= 1'b0;
    end else if (opnd_arrive) begin
      opnd_spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_head_free && opnd_spare_valid_q) opnd_head_q <= opnd_spare_q;
    else if (opnd_head_free && opnd_arrive) opnd_head_q <= opnd_i;
    if (!opnd_head_free && opnd_arrive) opnd_spare_q <= opnd_i;
  end

  // Merged engine outputs
  op_req_t rq_merged;
  wr_req_t wr_merged;
  cpl_t    cpl_merged;

  always_comb begin
    rq_merged  = '0;
    wr_merged  = '0;
    cpl_merged = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (eng_rq_valid[engine]) rq_merged = rq_merged | eng_rq[engine];
      if (eng_wr_valid[engine]) wr_merged = wr_merged | eng_wr[engine];
      if (eng_cpl_valid[engine]) cpl_merged = cpl_merged | eng_cpl[engine];
    end
  end

  // Request register
  logic    rq_valid_q;
  op_req_t rq_q;
  logic    rq_free;

  assign rq_free = !rq_valid_q || rq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rq_valid_q <= 1'b0;
    else if (rq_free) rq_valid_q <= |eng_rq_valid;
  end

  always_ff @(posedge clk_i) begin
    if (rq_free && |eng_rq_valid) rq_q <= rq_merged;
  end

  assign rq_valid_o = rq_valid_q;
  assign rq_o = rq_q;

  // Write register
  logic    wr_valid_q;
  wr_req_t wr_q;
  logic    wr_free;

  assign wr_free = !wr_valid_q || wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_valid_q <= 1'b0;
    else if (wr_free) wr_valid_q <= |eng_wr_valid;
  end

  always_ff @(posedge clk_i) begin
    if (wr_free && |eng_wr_valid) wr_q <= wr_merged;
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;

  // Completions. A completion waits in the hold register until the engine's
  // last write leaves the write register. No second one can arrive behind it
  // because the engines decide completions only while wr_ready is high, and
  // it is low while one waits.
  logic cpl_arrive;
  logic cpl_hold_valid_q;
  cpl_t cpl_hold_q;
  cpl_t cpl_next;
  logic cpl_blocked;
  logic cpl_send;
  logic cpl_valid_q;
  cpl_t cpl_q;

  assign cpl_arrive = |eng_cpl_valid;
  assign cpl_next = cpl_hold_valid_q ? cpl_hold_q : cpl_merged;
  assign cpl_blocked = wr_valid_q && !wr_ready_i && wr_q.slot == cpl_next.slot;
  assign cpl_send = (cpl_hold_valid_q || cpl_arrive) && !cpl_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_hold_valid_q <= 1'b0;
      cpl_valid_q      <= 1'b0;
    end else begin
      cpl_hold_valid_q <= (cpl_hold_valid_q || cpl_arrive) && cpl_blocked;
      cpl_valid_q      <= cpl_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!cpl_hold_valid_q && cpl_arrive && cpl_blocked) cpl_hold_q <= cpl_merged;
    if (cpl_send) cpl_q <= cpl_next;
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // Engines
  mvu_perm_red u_red (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(eng_disp_valid[ENG_RED]),
    .disp_ready_o(eng_disp_ready[ENG_RED]),
    .disp_i      (route),
    .rq_valid_o  (eng_rq_valid[ENG_RED]),
    .rq_ready_i  (rq_free),
    .rq_o        (eng_rq[ENG_RED]),
    .opnd_valid_i(eng_opnd_valid[ENG_RED]),
    .opnd_ready_o(eng_opnd_ready[ENG_RED]),
    .opnd_i      (opnd_route),
    .wr_valid_o  (eng_wr_valid[ENG_RED]),
    .wr_ready_i  (wr_free),
    .wr_o        (eng_wr[ENG_RED]),
    .cpl_valid_o (eng_cpl_valid[ENG_RED]),
    .cpl_o       (eng_cpl[ENG_RED]),
    .idle_o      (eng_idle[ENG_RED])
  );

  mvu_perm_move u_move (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(eng_disp_valid[ENG_MOVE]),
    .disp_ready_o(eng_disp_ready[ENG_MOVE]),
    .disp_i      (route),
    .rq_valid_o  (eng_rq_valid[ENG_MOVE]),
    .rq_ready_i  (rq_free),
    .rq_o        (eng_rq[ENG_MOVE]),
    .opnd_valid_i(eng_opnd_valid[ENG_MOVE]),
    .opnd_ready_o(eng_opnd_ready[ENG_MOVE]),
    .opnd_i      (opnd_route),
    .wr_valid_o  (eng_wr_valid[ENG_MOVE]),
    .wr_ready_i  (wr_free),
    .wr_o        (eng_wr[ENG_MOVE]),
    .cpl_valid_o (eng_cpl_valid[ENG_MOVE]),
    .cpl_o       (eng_cpl[ENG_MOVE]),
    .idle_o      (eng_idle[ENG_MOVE])
  );

  mvu_perm_mask u_mask (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(eng_disp_valid[ENG_MASK]),
    .disp_ready_o(eng_disp_ready[ENG_MASK]),
    .disp_i      (route),
    .rq_valid_o  (eng_rq_valid[ENG_MASK]),
    .rq_ready_i  (rq_free),
    .rq_o        (eng_rq[ENG_MASK]),
    .opnd_valid_i(eng_opnd_valid[ENG_MASK]),
    .opnd_ready_o(eng_opnd_ready[ENG_MASK]),
    .opnd_i      (opnd_route),
    .wr_valid_o  (eng_wr_valid[ENG_MASK]),
    .wr_ready_i  (wr_free),
    .wr_o        (eng_wr[ENG_MASK]),
    .cpl_valid_o (eng_cpl_valid[ENG_MASK]),
    .cpl_o       (eng_cpl[ENG_MASK]),
    .idle_o      (eng_idle[ENG_MASK])
  );

  // One engine on the channels
  `MVU_ASSERT(OneRequester, $onehot0(eng_rq_valid), clk_i, rst_ni)
  `MVU_ASSERT(OneWriter, $onehot0(eng_wr_valid), clk_i, rst_ni)
  `MVU_ASSERT(OneCompleter, $onehot0(eng_cpl_valid), clk_i, rst_ni)
  `MVU_ASSERT(OwnerOnly,
              ((eng_rq_valid | eng_wr_valid | eng_cpl_valid) & ~(NUM_ENGINES'(1) << owner_q)) == '0,
              clk_i, rst_ni)
  `MVU_ASSERT(OneHeldCompletion, cpl_hold_valid_q |-> !cpl_arrive, clk_i, rst_ni)
  `MVU_ASSERT(CplBehindLastWrite, cpl_valid_o |-> !(wr_valid_o && wr_o.slot == cpl_o.slot), clk_i,
              rst_ni)
  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)

endmodule
