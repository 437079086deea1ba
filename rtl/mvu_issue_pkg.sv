// Types passed between the stages of the issue unit
package mvu_issue_pkg;

  import mvu_pkg::*;

  // CSRs tracked by decode
  typedef struct packed {
    vtype_t              vtype;
    logic [VL_W-1:0]     vl;
    logic [VSTART_W-1:0] vstart;
    vxrm_e               vxrm;
  } csr_state_t;

  // How an instruction leaves decode
  typedef enum logic [1:0] {
    KIND_VECTOR = 2'd0,
    KIND_LOCAL  = 2'd1,
    KIND_TRAP   = 2'd2
  } entry_kind_e;

  // Operand shapes of Spike checks
  typedef enum logic [4:0] {
    FMT_SSS,
    FMT_MSS,
    FMT_DSS,
    FMT_DDS,
    FMT_SDS,
    FMT_RED,
    FMT_SLIDE,
    FMT_GATHER,
    FMT_GATHER16,
    FMT_EXT,
    FMT_MASKOP,
    FMT_MSET,
    FMT_IOTA,
    FMT_ID,
    FMT_CPOP,
    FMT_COMPRESS,
    FMT_MVXS,
    FMT_MVSX,
    FMT_MVNR,
    FMT_LDST,
    FMT_LDST_INDEX,
    FMT_WHOLE
  } fmt_e;

  typedef enum logic [2:0] {
    SCAL_NONE,
    SCAL_X,
    SCAL_SIMM,
    SCAL_UIMM,
    SCAL_F
  } scal_e;

  // SEW sets
  localparam logic [3:0] SewAll = 4'b1111;
  localparam logic [3:0] SewFp = 4'b1110;
  localparam logic [3:0] SewFpWide = 4'b0110;
  localparam logic [3:0] SewToFp16 = 4'b0111;

  // Opcode table result
  typedef struct packed {
    logic              known;
    entry_kind_e       kind;
    unit_e             unit;
    logic [OP_W-1:0]   op;
    fmt_e              fmt;
    scal_e             scal;
    logic              vs1_vec;
    logic              vs2_vec;
    logic              reads_vd;
    logic              is_fp;
    logic [3:0]        sew_set;
    logic              mask_dst;
    logic              slide_over;
    logic signed [2:0] d_rel;
    logic signed [2:0] a_rel;
    logic signed [2:0] b_rel;
    logic              is_mem;
    logic              is_load;
    logic              is_ff;
    umop_e             umop;
    logic [1:0]        mem_eew;
  } shape_t;

  localparam int unsigned RANGE_COUNT_W = 7;

  // Registers an operand covers. A fractional EMUL (half) only touches the
  // first group of each register.
  typedef struct packed {
    logic                     valid;
    logic [VREG_W-1:0]        base;
    logic [RANGE_COUNT_W-1:0] count;
    logic                     half;
  } reg_range_t;

  localparam int unsigned NUM_READ_RANGES = 4;

  typedef struct packed {
    logic [TAG_W-1:0]                 tag;
    entry_kind_e                      kind;
    logic                             mem_opcode;
    logic                             ff;
    logic                             fp_scalar;
    logic [31:0]                      insn;
    uop_t                             uop;
    reg_range_t [NUM_READ_RANGES-1:0] reads;
    reg_range_t                       writes;
    logic [XLEN-1:0]                  result;
    csr_state_t                       csr_after;
    logic                             vxsat_we;
    logic                             vxsat_value;
  } dec_t;

  // Dispatch register
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    entry_kind_e      kind;
    logic             mem_opcode;
    logic             ff;
    logic [31:0]      insn;
    uop_t             uop;
    logic [XLEN-1:0]  result;
    csr_state_t       csr_after;
    logic             vxsat_we;
    logic             vxsat_value;
  } staged_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    entry_kind_e       kind;
    logic [SLOT_W-1:0] slot;
    logic              mem;
    logic [31:0]       insn;
    logic [XLEN-1:0]   result;
    csr_state_t        csr_after;
    logic              vxsat_we;
    logic              vxsat_value;
  } rt_entry_t;

  // Vector CSR reset values
  localparam csr_state_t CSR_RESET = '{
      vtype: '{vill: 1'b1, vma: 1'b0, vta: 1'b0, sew_rsvd: 1'b0, sew: SEW_8, lmul: LMUL_1},
      vl: '0,
      vstart: '0,
      vxrm: VXRM_RNU
  };

endpackage
