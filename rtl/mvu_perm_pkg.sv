// Permutation unit types
package mvu_perm_pkg;
  import mvu_pkg::*;

  // Engines
  typedef enum logic [1:0] {
    ENG_RED  = 2'd0,
    ENG_MOVE = 2'd1,
    ENG_MASK = 2'd2
  } perm_engine_e;
  localparam int unsigned NUM_ENGINES = 3;

  // Engine by opcode range, which relies on the order of the perm opcodes
  function automatic perm_engine_e engine_of(logic [OP_W-1:0] op);
    if (op <= OP_W'(PERM_FWREDUSUM)) return ENG_RED;
    if (op <= OP_W'(PERM_COMPRESS)) return ENG_MOVE;
    return ENG_MASK;
  endfunction

  // Reduction FP adder
  typedef enum logic [1:0] {
    FADD_ADD = 2'd0,
    FADD_MIN = 2'd1,
    FADD_MAX = 2'd2
  } fadd_op_e;

  localparam int unsigned FADD_STAGES = 3;
  localparam int unsigned FADD_TAG_W = 8;

endpackage
