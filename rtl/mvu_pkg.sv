// Matera-VPU shared parameters, types and unit channels
package mvu_pkg;

  // Architecture
  localparam int unsigned XLEN = 64;
  localparam int unsigned VLEN = 512;
  localparam int unsigned ELEN = 64;
  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned NUM_VREGS = 32;
  localparam int unsigned VREG_W = 5;

  // Datapath geometry
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned GROUP_W = NUM_LANES * LANE_W;
  localparam int unsigned GROUP_BYTES = GROUP_W / 8;
  localparam int unsigned GROUPS_PER_REG = VLEN / GROUP_W;
  localparam int unsigned NUM_GROUPS = NUM_VREGS * GROUPS_PER_REG;
  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int unsigned MAX_GROUP_ELEMS = GROUP_W / 8;
  localparam int unsigned MASK_STEP_W = MAX_GROUP_ELEMS;

  // Register file banking
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_DEPTH = NUM_GROUPS / NUM_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  // Element counts
  localparam int unsigned VLMAX_MAX = VLEN * 8 / 8;
  localparam int unsigned VL_W = $clog2(VLMAX_MAX) + 1;
  localparam int unsigned VSTART_W = $clog2(VLEN);
  localparam int unsigned ELEM_IDX_W = $clog2(VLMAX_MAX);

  // Queues and in-flight state
  localparam int unsigned IQ_DEPTH = 8;
  localparam int unsigned RT_DEPTH = 16;
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned TAG_W = 8;
  localparam int unsigned CTX_W = 16;

  // Memory system
  localparam int unsigned PADDR_W = 48;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned HUGE_OFFSET_W = 21;
  localparam int unsigned VPN_W = XLEN - PAGE_OFFSET_W;
  localparam int unsigned PPN_W = PADDR_W - PAGE_OFFSET_W;
  localparam int unsigned TLB_ID_W = 3;
  localparam int unsigned TLB_MAX_OUTSTANDING = 4;
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned AXI_DATA_W = GROUP_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_READS = 32;
  localparam int unsigned AXI_MAX_WRITES = 16;
  localparam int unsigned AXI_BOUNDARY_W = 12;

  // Encodings
  typedef enum logic [1:0] {
    SEW_8  = 2'd0,
    SEW_16 = 2'd1,
    SEW_32 = 2'd2,
    SEW_64 = 2'd3
  } vsew_e;

  typedef enum logic [2:0] {
    LMUL_1    = 3'd0,
    LMUL_2    = 3'd1,
    LMUL_4    = 3'd2,
    LMUL_8    = 3'd3,
    LMUL_RSVD = 3'd4,
    LMUL_F8   = 3'd5,
    LMUL_F4   = 3'd6,
    LMUL_F2   = 3'd7
  } vlmul_e;

  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  typedef enum logic [2:0] {
    FRM_RNE = 3'd0,
    FRM_RTZ = 3'd1,
    FRM_RDN = 3'd2,
    FRM_RUP = 3'd3,
    FRM_RMM = 3'd4,
    FRM_DYN = 3'd7
  } frm_e;

  typedef struct packed {
    logic   vill;
    logic   vma;
    logic   vta;
    logic   sew_rsvd;
    vsew_e  sew;
    vlmul_e lmul;
  } vtype_t;

  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00a;
  localparam logic [11:0] CSR_VCSR = 12'h00f;
  localparam logic [11:0] CSR_VL = 12'hc20;
  localparam logic [11:0] CSR_VTYPE = 12'hc21;
  localparam logic [11:0] CSR_VLENB = 12'hc22;

  typedef enum logic [4:0] {
    CAUSE_ILLEGAL_INSN = 5'd2,
    CAUSE_LD_MISALIGN  = 5'd4,
    CAUSE_LD_ACCESS    = 5'd5,
    CAUSE_ST_MISALIGN  = 5'd6,
    CAUSE_ST_ACCESS    = 5'd7,
    CAUSE_LD_PAGE      = 5'd13,
    CAUSE_ST_PAGE      = 5'd15
  } cause_e;

  // Functional units and their register file ports
  typedef enum logic [2:0] {
    UNIT_IALU = 3'd0,
    UNIT_IMUL = 3'd1,
    UNIT_FMA  = 3'd2,
    UNIT_FDIV = 3'd3,
    UNIT_PERM = 3'd4,
    UNIT_LSU  = 3'd5,
    UNIT_NONE = 3'd7
  } unit_e;
  localparam int unsigned NUM_UNITS = 6;

  // Operand requesters, one operand queue each
  typedef enum logic [3:0] {
    RQ_IALU = 4'd0,
    RQ_IMUL = 4'd1,
    RQ_FMA  = 4'd2,
    RQ_FDIV = 4'd3,
    RQ_PERM = 4'd4,
    RQ_LPX  = 4'd5,
    RQ_LDX  = 4'd6,
    RQ_LDW  = 4'd7,
    RQ_STD  = 4'd8
  } rq_e;
  localparam int unsigned NUM_RQ = 9;

  // Register file write ports, also the completion ports
  typedef enum logic [2:0] {
    WP_IALU = 3'd0,
    WP_IMUL = 3'd1,
    WP_FMA  = 3'd2,
    WP_FDIV = 3'd3,
    WP_PERM = 3'd4,
    WP_LSD  = 3'd5
  } wp_e;
  localparam int unsigned NUM_WP = 6;

  localparam int unsigned OP_W = 7;

  typedef enum logic [OP_W-1:0] {
    IALU_ADD,
    IALU_SUB,
    IALU_RSUB,
    IALU_AND,
    IALU_OR,
    IALU_XOR,
    IALU_SLL,
    IALU_SRL,
    IALU_SRA,
    IALU_MINU,
    IALU_MIN,
    IALU_MAXU,
    IALU_MAX,
    IALU_MSEQ,
    IALU_MSNE,
    IALU_MSLTU,
    IALU_MSLT,
    IALU_MSLEU,
    IALU_MSLE,
    IALU_MSGTU,
    IALU_MSGT,
    IALU_MERGE,
    IALU_MV,
    IALU_ADC,
    IALU_SBC,
    IALU_MADC,
    IALU_MSBC,
    IALU_WADDU,
    IALU_WADD,
    IALU_WSUBU,
    IALU_WSUB,
    IALU_ZEXT,
    IALU_SEXT,
    IALU_NSRL,
    IALU_NSRA,
    IALU_MVNR,
    IALU_SADDU,
    IALU_SADD,
    IALU_SSUBU,
    IALU_SSUB,
    IALU_AADDU,
    IALU_AADD,
    IALU_ASUBU,
    IALU_ASUB,
    IALU_SSRL,
    IALU_SSRA,
    IALU_NCLIPU,
    IALU_NCLIP
  } ialu_op_e;

  typedef enum logic [OP_W-1:0] {
    IMUL_MUL,
    IMUL_MULH,
    IMUL_MULHU,
    IMUL_MULHSU,
    IMUL_DIVU,
    IMUL_DIV,
    IMUL_REMU,
    IMUL_REM,
    IMUL_MACC,
    IMUL_NMSAC,
    IMUL_MADD,
    IMUL_NMSUB,
    IMUL_WMULU,
    IMUL_WMUL,
    IMUL_WMULSU,
    IMUL_WMACCU,
    IMUL_WMACC,
    IMUL_WMACCSU,
    IMUL_WMACCUS,
    IMUL_SMUL
  } imul_op_e;

  typedef enum logic [OP_W-1:0] {
    FMA_ADD,
    FMA_SUB,
    FMA_RSUB,
    FMA_MUL,
    FMA_MACC,
    FMA_NMACC,
    FMA_MSAC,
    FMA_NMSAC,
    FMA_MADD,
    FMA_NMADD,
    FMA_MSUB,
    FMA_NMSUB,
    FMA_WADD,
    FMA_WSUB,
    FMA_WADDW,
    FMA_WSUBW,
    FMA_WMUL,
    FMA_WMACC,
    FMA_WNMACC,
    FMA_WMSAC,
    FMA_WNMSAC
  } fma_op_e;

  typedef enum logic [OP_W-1:0] {
    FDIV_DIV,
    FDIV_RDIV,
    FDIV_SQRT,
    FDIV_REC7,
    FDIV_RSQRT7,
    FDIV_MIN,
    FDIV_MAX,
    FDIV_SGNJ,
    FDIV_SGNJN,
    FDIV_SGNJX,
    FDIV_MFEQ,
    FDIV_MFNE,
    FDIV_MFLT,
    FDIV_MFLE,
    FDIV_MFGT,
    FDIV_MFGE,
    FDIV_CLASS,
    FDIV_CVT_XU_F,
    FDIV_CVT_X_F,
    FDIV_CVT_RTZ_XU_F,
    FDIV_CVT_RTZ_X_F,
    FDIV_CVT_F_XU,
    FDIV_CVT_F_X,
    FDIV_WCVT_XU_F,
    FDIV_WCVT_X_F,
    FDIV_WCVT_RTZ_XU_F,
    FDIV_WCVT_RTZ_X_F,
    FDIV_WCVT_F_XU,
    FDIV_WCVT_F_X,
    FDIV_WCVT_F_F,
    FDIV_NCVT_XU_F,
    FDIV_NCVT_X_F,
    FDIV_NCVT_RTZ_XU_F,
    FDIV_NCVT_RTZ_X_F,
    FDIV_NCVT_F_XU,
    FDIV_NCVT_F_X,
    FDIV_NCVT_F_F,
    FDIV_NCVT_ROD_F_F
  } fdiv_op_e;

  typedef enum logic [OP_W-1:0] {
    PERM_REDSUM,
    PERM_REDAND,
    PERM_REDOR,
    PERM_REDXOR,
    PERM_REDMINU,
    PERM_REDMIN,
    PERM_REDMAXU,
    PERM_REDMAX,
    PERM_WREDSUMU,
    PERM_WREDSUM,
    PERM_FREDOSUM,
    PERM_FREDUSUM,
    PERM_FREDMAX,
    PERM_FREDMIN,
    PERM_FWREDOSUM,
    PERM_FWREDUSUM,
    PERM_SLIDEUP,
    PERM_SLIDEDOWN,
    PERM_SLIDE1UP,
    PERM_SLIDE1DOWN,
    PERM_FSLIDE1UP,
    PERM_FSLIDE1DOWN,
    PERM_RGATHER,
    PERM_RGATHEREI16,
    PERM_COMPRESS,
    PERM_MAND,
    PERM_MNAND,
    PERM_MANDN,
    PERM_MXOR,
    PERM_MOR,
    PERM_MNOR,
    PERM_MORN,
    PERM_MXNOR,
    PERM_CPOP,
    PERM_FIRST,
    PERM_MSBF,
    PERM_MSIF,
    PERM_MSOF,
    PERM_IOTA,
    PERM_ID,
    PERM_MV_X_S,
    PERM_MV_S_X,
    PERM_FMV_F_S,
    PERM_FMV_S_F
  } perm_op_e;

  typedef enum logic [OP_W-1:0] {
    LSU_LOAD,
    LSU_STORE
  } lsu_op_e;

  // Memory addressing modes
  typedef enum logic [1:0] {
    MOP_UNIT    = 2'd0,
    MOP_INDEX_U = 2'd1,
    MOP_STRIDED = 2'd2,
    MOP_INDEX_O = 2'd3
  } mop_e;

  typedef enum logic [1:0] {
    UMOP_NORMAL = 2'd0,
    UMOP_WHOLE  = 2'd1,
    UMOP_MASK   = 2'd2,
    UMOP_FF     = 2'd3
  } umop_e;

  typedef enum logic [1:0] {
    SRC_VEC    = 2'd0,
    SRC_SCALAR = 2'd1,
    SRC_NONE   = 2'd2
  } src_e;

  typedef struct packed {
    mop_e       mop;
    umop_e      umop;
    logic [2:0] nf;
    vsew_e      eew;
  } mem_info_t;

  // Decoded micro-op. vl is the element count with whole-register and mask
  // accesses resolved, sew is the width the unit works at, and eew_a and
  // eew_b are the widths of the first and second source.
  typedef struct packed {
    unit_e                  unit;
    logic [OP_W-1:0]        op;
    vsew_e                  sew;
    vlmul_e                 lmul;
    vsew_e                  eew_d;
    vsew_e                  eew_a;
    vsew_e                  eew_b;
    logic                   mask_dst;
    logic [VL_W-1:0]        vl;
    logic [VSTART_W-1:0]    vstart;
    logic                   vm;
    logic                   vta;
    logic                   vma;
    src_e                   src_a;
    logic [VREG_W-1:0]      vd;
    logic [VREG_W-1:0]      vs1;
    logic [VREG_W-1:0]      vs2;
    logic [XLEN-1:0]        scalar;
    logic [XLEN-1:0]        rs2;
    frm_e                   frm;
    vxrm_e                  vxrm;
    mem_info_t              mem;
    logic [NUM_GROUPS-1:0]  rd_groups;
    logic                   rd_hold;
    logic [NUM_GROUPS-1:0]  wr_groups;
  } uop_t;

  // Sequencer to unit
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    uop_t              uop;
  } disp_t;

  // Read request operand selection
  typedef struct packed {
    logic                   valid;
    logic                   read;
    logic [GROUP_IDX_W-1:0] group;
    logic                   last;
    vsew_e                  eew;
    logic [1:0]             ratio;
    logic [2:0]             part;
    logic                   sext;
  } opnd_sel_t;

  // Unit to sequencer (checked), sequencer to register file (granted)
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [CTX_W-1:0]       ctx;
    opnd_sel_t              a;
    opnd_sel_t              b;
    opnd_sel_t              c;
    logic                   mask_valid;
    logic [ELEM_IDX_W-1:0]  mask_base;
    logic                   mask_last;
    logic                   dst_valid;
    logic [GROUP_IDX_W-1:0] dst_group;
  } op_req_t;

  // Register file to unit
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [CTX_W-1:0]       ctx;
    logic [GROUP_W-1:0]     a;
    logic [GROUP_W-1:0]     b;
    logic [GROUP_W-1:0]     c;
    logic [MASK_STEP_W-1:0] mask;
  } opnd_t;

  typedef enum logic [1:0] {
    WR_FULL   = 2'd0,
    WR_NARROW = 2'd1,
    WR_MASK   = 2'd2
  } wr_kind_e;

  // Unit to register file
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [GROUP_IDX_W-1:0] group;
    wr_kind_e               kind;
    logic                   half;
    logic [7:0]             bit_offset;
    logic [GROUP_W-1:0]     data;
    logic [GROUP_BYTES-1:0] be;
    logic                   last;
  } wr_req_t;

  // Register file to sequencer
  typedef struct packed {
    logic                   valid;
    logic [SLOT_W-1:0]      slot;
    logic [GROUP_IDX_W-1:0] group;
    logic                   last;
  } wr_done_t;

  typedef struct packed {
    logic                  valid;
    logic [SLOT_W-1:0]     slot;
    logic [NUM_GROUPS-1:0] release_groups;
  } rd_done_t;

  // Completion, unit to sequencer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [4:0]        fflags;
    logic              vxsat;
    logic [XLEN-1:0]   scalar;
  } cpl_t;

  // Pre-pass result, address unit to sequencer
  typedef enum logic [1:0] {
    PP_CLEAR = 2'd0,
    PP_FAULT = 2'd1,
    PP_TRIM  = 2'd2
  } pp_kind_e;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    pp_kind_e              kind;
    cause_e                cause;
    logic [XLEN-1:0]       tval;
    logic [ELEM_IDX_W-1:0] elem;
  } prepass_t;

  // Sequencer state for issue
  typedef struct packed {
    logic                  valid;
    logic                  complete;
    logic                  prepass_done;
    logic                  fault;
    logic                  trim;
    cause_e                cause;
    logic [XLEN-1:0]       tval;
    logic [ELEM_IDX_W-1:0] elem;
    logic [4:0]            fflags;
    logic                  vxsat;
    logic [XLEN-1:0]       scalar;
  } slot_info_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              committed;
  } commit_ptr_t;

  typedef struct packed {
    logic                 valid;
    logic [NUM_SLOTS-1:0] slots;
  } flush_t;

  // Address unit to data unit, one physical byte run of one instruction. Its
  // bytes land on consecutive register file bytes from vrf_byte on, and a run
  // of zero bytes only closes the instruction. The runs of an ordered indexed
  // load are read one after another.
  //
  // A unit-stride segment run (seg) covers whole field elements in memory
  // order instead. Its first element is field seg_field of the segment at byte
  // seg_first of every field's register group, and its last lies in the
  // segment at byte seg_last. Field f starts at register vreg + (f <<
  // seg_step), and vrf_byte is the register byte of the first element.
  localparam int unsigned TXN_BYTES_W = 10;
  localparam int unsigned VRF_BYTE_W = $clog2(NUM_GROUPS * GROUP_BYTES);
  localparam int unsigned LSU_TAG_W = 8;
  localparam int unsigned SEG_OFFSET_W = 8;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic                   store;
    logic                   masked;
    vsew_e                  eew;
    logic [VREG_W-1:0]      vreg;
    logic [PADDR_W-1:0]     addr;
    logic [TXN_BYTES_W-1:0] nbytes;
    logic [VRF_BYTE_W-1:0]  vrf_byte;
    logic                   first;
    logic                   last;
    logic                   ordered;
    logic                   seg;
    logic [2:0]             seg_nf;
    logic [1:0]             seg_step;
    logic [2:0]             seg_field;
    logic [SEG_OFFSET_W-1:0] seg_first;
    logic [SEG_OFFSET_W-1:0] seg_last;
  } mem_txn_t;

  // Address unit memory instruction
  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [LSU_TAG_W-1:0] tag;
    logic                 store;
    logic                 masked;
    logic                 ff;
    vsew_e                eew;
    logic [VREG_W-1:0]    vreg;
    logic [XLEN-1:0]      base;
    logic [VL_W-1:0]      vstart;
    logic [VL_W-1:0]      vl;
  } lsu_insn_t;

  // Translation buffer entry, one page run
  typedef enum logic [1:0] {
    TB_PAGE     = 2'd0,
    TB_MISALIGN = 2'd1,
    TB_EMPTY    = 2'd2
  } tb_kind_e;

  typedef enum logic [1:0] {
    TB_PENDING = 2'd0,
    TB_MOVE    = 2'd1,
    TB_END     = 2'd2,
    TB_DROP    = 2'd3
  } tb_outcome_e;

  typedef struct packed {
    logic [SLOT_W-1:0] insn;
    tb_kind_e          kind;
    logic [XLEN-1:0]   vaddr;
    logic [VL_W-1:0]   first_elem;
    logic [VL_W-1:0]   end_elem;
    logic              closed;
    logic              last;
    logic              translated;
    logic [PPN_W-1:0]  ppn;
    logic              huge_page;
    logic              page_fault;
    logic              access_fault;
    tb_outcome_e       outcome;
  } tb_entry_t;

  // Data unit instructions in flight per kind
  localparam int unsigned LSU_INSNS = 4;
  localparam int unsigned LSU_INSN_W = $clog2(LSU_INSNS);

  // Core interface
  typedef struct packed {
    logic [31:0]      insn;
    logic [XLEN-1:0]  rs1;
    logic [XLEN-1:0]  rs2;
    logic [2:0]       frm;
    logic [TAG_W-1:0] tag;
  } issue_req_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                trap;
    logic [4:0]          fflags;
    logic                vxsat;
    logic [VL_W-1:0]     vl;
    logic [XLEN-1:0]     scalar;
    cause_e              cause;
    logic [XLEN-1:0]     tval;
    logic [VSTART_W-1:0] vstart;
  } resp_t;

  // Translation port
  typedef struct packed {
    logic [TLB_ID_W-1:0] id;
    logic [VPN_W-1:0]    vpn;
    logic                store;
  } tlb_req_t;

  typedef enum logic [1:0] {
    TLB_OK           = 2'd0,
    TLB_PAGE_FAULT   = 2'd1,
    TLB_ACCESS_FAULT = 2'd2
  } tlb_status_e;

  typedef struct packed {
    logic [TLB_ID_W-1:0] id;
    logic [PPN_W-1:0]    ppn;
    logic                huge;
    tlb_status_e         status;
  } tlb_rsp_t;

  // AXI4 master channels
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  // Bank of a register-file lane word
  function automatic logic [BANK_IDX_W-1:0] bank_of(input logic [GROUP_IDX_W-1:0] group);
    logic [VREG_W-1:0] vreg;
    vreg = group[GROUP_IDX_W-1:1];
    return {vreg[4] ^ vreg[1], vreg[3] ^ vreg[2] ^ vreg[0]};
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] bank_addr_of(input logic [GROUP_IDX_W-1:0] group);
    return {group[GROUP_IDX_W-1:3], group[0]};
  endfunction

  function automatic int unsigned sew_bits(input vsew_e sew);
    return 8 << sew;
  endfunction

  // Last source reads of v0 under a mask. A v0 group that the mask of this
  // step or a later one has still to read is not released by a source read,
  // because a younger write would change the mask windows of the later steps.
  // The mask's own last use releases it, or completion if vl stops short.
  function automatic logic mask_holds(input logic mask_valid,
                                      input logic [ELEM_IDX_W-1:0] mask_base,
                                      input logic [GROUP_IDX_W-1:0] group);
    return mask_valid && group < GROUP_IDX_W'(GROUPS_PER_REG) &&
        group >= GROUP_IDX_W'(mask_base >> $clog2(GROUP_W));
  endfunction

  function automatic op_req_t hold_mask_groups(input op_req_t req);
    op_req_t held;
    held = req;
    held.a.last = req.a.last && !mask_holds(req.mask_valid, req.mask_base, req.a.group);
    held.b.last = req.b.last && !mask_holds(req.mask_valid, req.mask_base, req.b.group);
    held.c.last = req.c.last && !mask_holds(req.mask_valid, req.mask_base, req.c.group);
    return held;
  endfunction

endpackage
