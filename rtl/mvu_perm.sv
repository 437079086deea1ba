// Permutation unit. Three engines share the unit's channels: reductions,
// data moves (slides, gathers, compress) and mask operations with the scalar
// moves. An instruction goes to its engine only while the other two are
// idle, so requests, operands, writes and completions stay in program order
// and the shared channels need no more than an OR of the engines' outputs.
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

  // Dispatch routing
  assign target = engine_of(disp_i.uop.op);
  assign target_onehot = NUM_ENGINES'(1) << target;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      others_idle[engine] = &(eng_idle | (NUM_ENGINES'(1) << engine));
      eng_disp_valid[engine] = disp_valid_i && target_onehot[engine] && others_idle[engine];
    end
  end

  assign disp_ready_o = |(eng_disp_ready & target_onehot & others_idle);

  // The engine that took the last instruction owns the operand stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owner_q <= ENG_RED;
    else if (disp_valid_i && disp_ready_o) owner_q <= target;
  end

  assign eng_opnd_valid = opnd_valid_i ? (NUM_ENGINES'(1) << owner_q) : '0;
  assign opnd_ready_o = eng_opnd_ready[owner_q];

  // Shared outputs
  cpl_t cpl_merged;
  logic cpl_valid_q;
  cpl_t cpl_q;

  always_comb begin
    rq_o = '0;
    wr_o = '0;
    cpl_merged = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (eng_rq_valid[engine]) rq_o = rq_o | eng_rq[engine];
      if (eng_wr_valid[engine]) wr_o = wr_o | eng_wr[engine];
      if (eng_cpl_valid[engine]) cpl_merged = cpl_merged | eng_cpl[engine];
    end
  end

  assign rq_valid_o = |eng_rq_valid;
  assign wr_valid_o = |eng_wr_valid;

  // Completions leave a cycle late from a register of their own, because the
  // sequencer decodes the slot deep into its table. A later completion only
  // holds the slot a cycle longer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q       <= '0;
    end else begin
      cpl_valid_q <= |eng_cpl_valid;
      if (|eng_cpl_valid) cpl_q <= cpl_merged;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // Engines
  mvu_perm_red u_red (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(eng_disp_valid[ENG_RED]),
    .disp_ready_o(eng_disp_ready[ENG_RED]),
    .disp_i      (disp_i),
    .rq_valid_o  (eng_rq_valid[ENG_RED]),
    .rq_ready_i  (rq_ready_i),
    .rq_o        (eng_rq[ENG_RED]),
    .opnd_valid_i(eng_opnd_valid[ENG_RED]),
    .opnd_ready_o(eng_opnd_ready[ENG_RED]),
    .opnd_i      (opnd_i),
    .wr_valid_o  (eng_wr_valid[ENG_RED]),
    .wr_ready_i  (wr_ready_i),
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
    .disp_i      (disp_i),
    .rq_valid_o  (eng_rq_valid[ENG_MOVE]),
    .rq_ready_i  (rq_ready_i),
    .rq_o        (eng_rq[ENG_MOVE]),
    .opnd_valid_i(eng_opnd_valid[ENG_MOVE]),
    .opnd_ready_o(eng_opnd_ready[ENG_MOVE]),
    .opnd_i      (opnd_i),
    .wr_valid_o  (eng_wr_valid[ENG_MOVE]),
    .wr_ready_i  (wr_ready_i),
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
    .disp_i      (disp_i),
    .rq_valid_o  (eng_rq_valid[ENG_MASK]),
    .rq_ready_i  (rq_ready_i),
    .rq_o        (eng_rq[ENG_MASK]),
    .opnd_valid_i(eng_opnd_valid[ENG_MASK]),
    .opnd_ready_o(eng_opnd_ready[ENG_MASK]),
    .opnd_i      (opnd_i),
    .wr_valid_o  (eng_wr_valid[ENG_MASK]),
    .wr_ready_i  (wr_ready_i),
    .wr_o        (eng_wr[ENG_MASK]),
    .cpl_valid_o (eng_cpl_valid[ENG_MASK]),
    .cpl_o       (eng_cpl[ENG_MASK]),
    .idle_o      (eng_idle[ENG_MASK])
  );

  // Only the owner works, so the shared channels never see two engines
  `MVU_ASSERT(OneRequester, $onehot0(eng_rq_valid), clk_i, rst_ni)
  `MVU_ASSERT(OneWriter, $onehot0(eng_wr_valid), clk_i, rst_ni)
  `MVU_ASSERT(OneCompleter, $onehot0(eng_cpl_valid), clk_i, rst_ni)
  `MVU_ASSERT(OwnerOnly, ((eng_rq_valid | eng_wr_valid | eng_cpl_valid) &
                          ~(NUM_ENGINES'(1) << owner_q)) == '0, clk_i, rst_ni)

endmodule
