// Unit testbench of mvu_perm, standing in for the sequencer and register file

module tb_perm;
  import mvu_pkg::*;
  import mvu_ref_pkg::*;

  localparam int GroupBytes = GROUP_BYTES;
  localparam int GroupBits = GROUP_W;
  localparam int VrfBytes = NUM_VREGS * VLENB;
  localparam int VrfBits = VrfBytes * 8;
  localparam int CycleLimit = 1000000;
  localparam int StallLimit = 20000;

  localparam bit [2:0] IVV = 3'd0;
  localparam bit [2:0] FVV = 3'd1;
  localparam bit [2:0] MVV = 3'd2;
  localparam bit [2:0] IVI = 3'd3;
  localparam bit [2:0] IVX = 3'd4;
  localparam bit [2:0] FVF = 3'd5;
  localparam bit [2:0] MVX = 3'd6;

  // x10 (a0) carries the scalar of the .vx and .vf forms
  localparam bit [4:0] ScalarReg = 5'd10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic    disp_valid;
  logic    disp_ready;
  disp_t   disp;
  logic    rq_valid;
  logic    rq_ready;
  op_req_t rq;
  logic    opnd_valid;
  logic    opnd_ready;
  opnd_t   opnd;
  logic    wr_valid;
  logic    wr_ready;
  wr_req_t wr;
  logic    cpl_valid;
  cpl_t    cpl;

  mvu_perm dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_ready_o(disp_ready),
      .disp_i      (disp),
      .rq_valid_o  (rq_valid),
      .rq_ready_i  (rq_ready),
      .rq_o        (rq),
      .opnd_valid_i(opnd_valid),
      .opnd_ready_o(opnd_ready),
      .opnd_i      (opnd),
      .wr_valid_o  (wr_valid),
      .wr_ready_i  (wr_ready),
      .wr_o        (wr),
      .cpl_valid_o (cpl_valid),
      .cpl_o       (cpl)
  );

  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Instruction table

  typedef enum int {
    ENGINE_RED,
    ENGINE_MOVE,
    ENGINE_MASK,
    ENGINE_SCALAR
  } engine_e;

  typedef struct {
    string    name;
    bit [5:0] funct6;
    bit [2:0] funct3;
    bit [4:0] selector;
    engine_e  engine;
  } op_entry_t;

  // The selector is the vs1 field of the unary forms, and 31 where vs1 is a register
  op_entry_t op_table[$] = '{
      '{"vredsum.vs", 6'b000000, MVV, 5'd31, ENGINE_RED},
      '{"vredand.vs", 6'b000001, MVV, 5'd31, ENGINE_RED},
      '{"vredor.vs", 6'b000010, MVV, 5'd31, ENGINE_RED},
      '{"vredxor.vs", 6'b000011, MVV, 5'd31, ENGINE_RED},
      '{"vredminu.vs", 6'b000100, MVV, 5'd31, ENGINE_RED},
      '{"vredmin.vs", 6'b000101, MVV, 5'd31, ENGINE_RED},
      '{"vredmaxu.vs", 6'b000110, MVV, 5'd31, ENGINE_RED},
      '{"vredmax.vs", 6'b000111, MVV, 5'd31, ENGINE_RED},
      '{"vwredsumu.vs", 6'b110000, IVV, 5'd31, ENGINE_RED},
      '{"vwredsum.vs", 6'b110001, IVV, 5'd31, ENGINE_RED},
      '{"vfredusum.vs", 6'b000001, FVV, 5'd31, ENGINE_RED},
      '{"vfredosum.vs", 6'b000011, FVV, 5'd31, ENGINE_RED},
      '{"vfredmin.vs", 6'b000101, FVV, 5'd31, ENGINE_RED},
      '{"vfredmax.vs", 6'b000111, FVV, 5'd31, ENGINE_RED},
      '{"vfwredusum.vs", 6'b110001, FVV, 5'd31, ENGINE_RED},
      '{"vfwredosum.vs", 6'b110011, FVV, 5'd31, ENGINE_RED},
      '{"vslideup.vx", 6'b001110, IVX, 5'd31, ENGINE_MOVE},
      '{"vslideup.vi", 6'b001110, IVI, 5'd31, ENGINE_MOVE},
      '{"vslidedown.vx", 6'b001111, IVX, 5'd31, ENGINE_MOVE},
      '{"vslidedown.vi", 6'b001111, IVI, 5'd31, ENGINE_MOVE},
      '{"vslide1up.vx", 6'b001110, MVX, 5'd31, ENGINE_MOVE},
      '{"vslide1down.vx", 6'b001111, MVX, 5'd31, ENGINE_MOVE},
      '{"vfslide1up.vf", 6'b001110, FVF, 5'd31, ENGINE_MOVE},
      '{"vfslide1down.vf", 6'b001111, FVF, 5'd31, ENGINE_MOVE},
      '{"vrgather.vv", 6'b001100, IVV, 5'd31, ENGINE_MOVE},
      '{"vrgather.vx", 6'b001100, IVX, 5'd31, ENGINE_MOVE},
      '{"vrgather.vi", 6'b001100, IVI, 5'd31, ENGINE_MOVE},
      '{"vrgatherei16.vv", 6'b001110, IVV, 5'd31, ENGINE_MOVE},
      '{"vcompress.vm", 6'b010111, MVV, 5'd31, ENGINE_MOVE},
      '{"vmand.mm", 6'b011001, MVV, 5'd31, ENGINE_MASK},
      '{"vmnand.mm", 6'b011101, MVV, 5'd31, ENGINE_MASK},
      '{"vmandn.mm", 6'b011000, MVV, 5'd31, ENGINE_MASK},
      '{"vmxor.mm", 6'b011011, MVV, 5'd31, ENGINE_MASK},
      '{"vmor.mm", 6'b011010, MVV, 5'd31, ENGINE_MASK},
      '{"vmnor.mm", 6'b011110, MVV, 5'd31, ENGINE_MASK},
      '{"vmorn.mm", 6'b011100, MVV, 5'd31, ENGINE_MASK},
      '{"vmxnor.mm", 6'b011111, MVV, 5'd31, ENGINE_MASK},
      '{"vcpop.m", 6'b010000, MVV, 5'd16, ENGINE_MASK},
      '{"vfirst.m", 6'b010000, MVV, 5'd17, ENGINE_MASK},
      '{"vmsbf.m", 6'b010100, MVV, 5'd1, ENGINE_MASK},
      '{"vmsof.m", 6'b010100, MVV, 5'd2, ENGINE_MASK},
      '{"vmsif.m", 6'b010100, MVV, 5'd3, ENGINE_MASK},
      '{"viota.m", 6'b010100, MVV, 5'd16, ENGINE_MASK},
      '{"vid.v", 6'b010100, MVV, 5'd17, ENGINE_MASK},
      '{"vmv.x.s", 6'b010000, MVV, 5'd0, ENGINE_SCALAR},
      '{"vmv.s.x", 6'b010000, MVX, 5'd31, ENGINE_SCALAR},
      '{"vfmv.f.s", 6'b010000, FVV, 5'd0, ENGINE_SCALAR},
      '{"vfmv.s.f", 6'b010000, FVF, 5'd31, ENGINE_SCALAR}
  };

  // One instruction with the vtype and vl it runs under
  typedef struct {
    int        entry;
    perm_op_e  op;
    int        sew;
    int        lmul_log;
    int        vl;
    bit        vm;
    bit        vta;
    bit        vma;
    int        vd;
    int        vs1;
    int        vs2;
    bit [63:0] rs1;
    bit [2:0]  frm;
    bit [31:0] insn;
  } insn_t;

  // Test knobs
  string test_name;
  int seed;
  int num_insns;
  int disp_pct;
  int rq_pct;
  int opnd_pct;
  int opnd_delay_max;
  int wr_pct;
  int vl_zero_pct;
  int tame_pct;
  bit engines[engine_e];
  string skipped;
  int only_sew;
  int only_lmul_log;
  bit any_order;
  bit trace;
  insn_t directed[$];

  // Register state in program order (model) and as the DUT wrote it (tb_vrf)
  mvu_ref model;
  byte unsigned tb_vrf[VrfBytes];

  // Legal SEW and LMUL pairs, visited in turn
  int config_sew[$];
  int config_lmul[$];
  int config_next;

  // Expected image, expected and seen write enables and scoreboard of each slot
  byte unsigned exp_vrf[NUM_SLOTS][VrfBytes];
  bit exp_en[NUM_SLOTS][VrfBits];
  bit got_en[NUM_SLOTS][VrfBits];
  bit slot_valid[NUM_SLOTS];
  bit slot_reserved[NUM_SLOTS];
  longint slot_age[NUM_SLOTS];
  bit [NUM_GROUPS-1:0] slot_dst[NUM_SLOTS];
  bit [NUM_GROUPS-1:0] slot_src[NUM_SLOTS];
  bit [NUM_GROUPS-1:0] slot_rd_pend[NUM_SLOTS];
  bit [NUM_GROUPS-1:0] slot_claimed[NUM_SLOTS];
  bit [NUM_GROUPS-1:0] slot_written[NUM_SLOTS];
  bit [NUM_GROUPS-1:0] slot_touched[NUM_SLOTS];
  int slot_last_source[NUM_SLOTS];
  insn_t slot_insn[NUM_SLOTS];
  ref_resp_t slot_resp[NUM_SLOTS];

  // Register file side
  typedef struct {
    opnd_t  data;
    longint ready_cycle;
  } opnd_entry_t;

  opnd_entry_t opnd_queue[$];
  logic [GROUP_W-1:0] held_a;
  logic [GROUP_W-1:0] held_b;

  // Handshake payloads of the previous cycle, for the stability checks
  bit rq_waiting;
  op_req_t rq_before;
  bit wr_waiting;
  wr_req_t wr_before;

  // Bookkeeping
  longint cycle;
  longint last_progress;
  int dispatched;
  int completed;
  longint dispatch_age;
  insn_t pending_insn;
  int pending_slot;
  bit disp_taken;
  bit opnd_taken;
  int writes_seen;
  int op_count[$];
  bit failed;

  function automatic int chance(int percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  function automatic int log2_int(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int vlmax_of(int sew, int lmul_log);
    return (VLEN << (lmul_log + 3)) / sew / 8;
  endfunction

  // +skip=<name>,<name> leaves those instructions out of the stream
  function automatic bit is_skipped(string name);
    string list = {",", skipped, ","};
    string key = {",", name, ","};
    for (int k = 0; k + key.len() <= list.len(); k++) begin
      if (list.substr(k, k + key.len() - 1) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_reduction(perm_op_e op);
    return op inside {[PERM_REDSUM : PERM_FWREDUSUM]};
  endfunction

  function automatic bit is_wide_reduction(perm_op_e op);
    return op inside {PERM_WREDSUMU, PERM_WREDSUM, PERM_FWREDOSUM, PERM_FWREDUSUM};
  endfunction

  function automatic bit is_mask_logic(perm_op_e op);
    return op inside {[PERM_MAND : PERM_MXNOR]};
  endfunction

  function automatic bit is_mask_set(perm_op_e op);
    return op inside {PERM_MSBF, PERM_MSIF, PERM_MSOF};
  endfunction

  // Gathers and compress read in a data-dependent order
  function automatic bit unordered_reader(perm_op_e op);
    return op inside {PERM_RGATHER, PERM_RGATHEREI16, PERM_COMPRESS};
  endfunction

  function automatic bit vs1_is_vector(insn_t in);
    op_entry_t e = op_table[in.entry];
    return e.funct3 inside {IVV, FVV, MVV} && e.selector == 5'd31;
  endfunction

  function automatic bit scalar_form(insn_t in);
    return op_table[in.entry].funct3 inside {IVX, IVI, FVF, MVX};
  endfunction

  function automatic string describe(insn_t in);
    op_entry_t e = op_table[in.entry];
    string operands;
    unique case (e.funct3)
      IVX, MVX, FVF: operands = $sformatf("v%0d, v%0d, %h", in.vd, in.vs2, in.rs1);
      IVI: operands = $sformatf("v%0d, v%0d, %0d", in.vd, in.vs2, in.vs1);
      default:
      operands = e.selector == 5'd31 ? $sformatf("v%0d, v%0d, v%0d", in.vd, in.vs2, in.vs1) :
          $sformatf("v%0d, v%0d", in.vd, in.vs2);
    endcase
    return $sformatf(
        "%s %s%s (e%0d lmul_log %0d vl %0d frm %0d)",
        e.name,
        operands,
        in.vm ? "" : ", v0.t",
        in.sew,
        in.lmul_log,
        in.vl,
        in.frm
    );
  endfunction

  // Instruction generation

  function automatic bit [31:0] encode(insn_t in);
    op_entry_t e = op_table[in.entry];
    bit [4:0] field1;
    unique case (e.funct3)
      IVX, MVX, FVF: field1 = ScalarReg;
      IVI: field1 = 5'(in.vs1);
      default: field1 = e.selector == 5'd31 ? 5'(in.vs1) : e.selector;
    endcase
    return {e.funct6, in.vm, 5'(in.vs2), field1, e.funct3, 5'(in.vd), 7'h57};
  endfunction

  function automatic void set_model_config(insn_t in);
    bit [2:0] lmul_field = in.lmul_log >= 0 ? 3'(in.lmul_log) : 3'(8 + in.lmul_log);
    model.vtype = {56'd0, in.vma, in.vta, 3'(log2_int(in.sew) - 3), lmul_field};
    model.vl = VL_W'(in.vl);
    model.vstart = '0;
  endfunction

  function automatic bit [63:0] random_scalar(int limit);
    unique case ($urandom_range(
        8, 0
    ))
      0: return 64'd0;
      1: return 64'd1;
      2: return 64'(limit - 1);
      3: return 64'(limit);
      4: return 64'(limit + int'($urandom_range(40, 1)));
      5: return {1'b1, 63'($urandom_range(3, 0))};
      6: return {$urandom, $urandom};
      default: return 64'($urandom_range(limit, 0));
    endcase
  endfunction

  // FP scalar at SEW, mostly NaN-boxed
  function automatic bit [63:0] random_fp_scalar(int sew);
    bit [63:0] value = {$urandom, $urandom};
    if (sew < 64 && chance(90)) value |= ~64'd0 << sew;
    return value;
  endfunction

  function automatic int pick_reg(int count);
    if (count < 1) count = 1;
    return $urandom_range(NUM_VREGS / count - 1, 0) * count;
  endfunction

  function automatic insn_t random_insn();
    insn_t in;
    int sew = config_sew[config_next];
    int lmul_log = config_lmul[config_next];
    int vlmax = vlmax_of(sew, lmul_log);
    int group = lmul_log > 0 ? 1 << lmul_log : 1;
    config_next = (config_next + 1) % config_sew.size();

    for (int attempt = 0; attempt < 500; attempt++) begin
      op_entry_t e;
      ref_insn_t d;
      int roll;
      in = '{default: 0, op: PERM_REDSUM};
      in.entry = $urandom_range(op_table.size() - 1, 0);
      e = op_table[in.entry];
      if (!engines.exists(e.engine) || is_skipped(e.name)) continue;

      in.sew = sew;
      in.lmul_log = lmul_log;
      roll = $urandom_range(99, 0);
      if (roll < vl_zero_pct) in.vl = 0;
      else if (roll < vl_zero_pct + 40) in.vl = vlmax;
      else if (roll < vl_zero_pct + 50) in.vl = 1;
      else in.vl = $urandom_range(vlmax, 1);
      in.vm  = chance(60);
      in.vta = chance(50);
      in.vma = chance(50);
      in.frm = 3'($urandom_range(4, 0));

      in.vd  = chance(50) ? pick_reg(group) : $urandom_range(31, 0);
      in.vs2 = chance(50) ? pick_reg(group) : $urandom_range(31, 0);
      in.vs1 = chance(70) ? pick_reg(group) : $urandom_range(31, 0);
      if (e.funct6 == 6'b001110 && e.funct3 == IVV) begin
        int index_log = lmul_log + 4 - log2_int(sew);
        in.vs1 = pick_reg(index_log > 0 ? 1 << index_log : 1);
      end
      if (is_reduction(op_from(in)) && chance(20)) in.vd = in.vs2;
      if (chance(10)) in.vs1 = in.vd;

      unique case (e.funct3)
        IVI: in.vs1 = $urandom_range(31, 0);
        IVX, MVX: in.rs1 = random_scalar(vlmax);
        FVF: in.rs1 = random_fp_scalar(sew);
        default: ;
      endcase
      if (e.funct6 == 6'b010000 && e.funct3 inside {MVX, FVF}) in.vs2 = 0;
      if (e.funct6 == 6'b010100 && e.selector == 5'd17) in.vs2 = 0;
      if (e.funct6 == 6'b010000 && e.funct3 inside {MVV, FVV} && e.selector == 5'd0) in.vm = 1'b1;

      in.insn = encode(in);
      set_model_config(in);
      d = model.decode(in.insn);
      if (d.kind != KIND_ARITH || d.unit != UNIT_PERM) continue;
      if (!model.legal_arith(d, in.frm)) continue;
      in.op = perm_op_e'(d.op);
      return in;
    end
    $display("TEST FAILED: no legal instruction at e%0d lmul_log %0d", sew, lmul_log);
    $fatal(1);
    return in;
  endfunction

  // A fixed instruction, checked for legality like the random ones
  function automatic insn_t make_insn(string name, int sew, int lmul_log, int vl, int vd, int vs2,
                                      int vs1, bit [63:0] rs1 = '0, bit vm = 1'b1);
    insn_t in = '{default: 0, op: PERM_REDSUM};
    ref_insn_t d;
    in.entry = -1;
    foreach (op_table[k]) if (op_table[k].name == name) in.entry = k;
    if (in.entry < 0) fail($sformatf("no instruction %s", name));
    in.sew = sew;
    in.lmul_log = lmul_log;
    in.vl = vl;
    in.vm = vm;
    in.vd = vd;
    in.vs2 = vs2;
    in.vs1 = vs1;
    in.rs1 = rs1;
    in.insn = encode(in);
    set_model_config(in);
    d = model.decode(in.insn);
    if (d.kind != KIND_ARITH || !model.legal_arith(d, in.frm))
      fail($sformatf("directed instruction is illegal: %s", describe(in)));
    in.op = perm_op_e'(d.op);
    return in;
  endfunction

  function automatic perm_op_e op_from(insn_t in);
    ref_insn_t d;
    d = model.decode(encode(in));
    return perm_op_e'(d.op);
  endfunction

  // The micro-op as decode builds it

  function automatic bit [NUM_GROUPS-1:0] reg_groups(int vreg, int emul_log);
    bit [NUM_GROUPS-1:0] groups = '0;
    int count = emul_log > 0 ? 1 << emul_log : 1;
    for (int r = vreg; r < vreg + count && r < NUM_VREGS; r++) begin
      groups[2*r]   = 1'b1;
      groups[2*r+1] = emul_log >= 0;
    end
    return groups;
  endfunction

  // A mask register marks its first group unless more than 256 bits can be live
  function automatic bit [NUM_GROUPS-1:0] mask_groups(insn_t in, int vreg);
    return reg_groups(vreg, (in.sew == 8 && in.lmul_log == 3) ? 0 : -1);
  endfunction

  function automatic bit [NUM_GROUPS-1:0] element_groups(int vreg);
    return reg_groups(vreg, -1);
  endfunction

  function automatic vsew_e sew_code(int bits);
    return vsew_e'(log2_int(bits) - 3);
  endfunction

  function automatic uop_t to_uop(insn_t in);
    uop_t uop = '0;
    perm_op_e op = in.op;
    int wide = is_wide_reduction(op) ? 2 * in.sew : in.sew;
    uop.unit = UNIT_PERM;
    uop.op = OP_W'(op);
    uop.sew = sew_code(in.sew);
    uop.lmul = in.lmul_log >= 0 ? vlmul_e'(in.lmul_log) : vlmul_e'(8 + in.lmul_log);
    uop.eew_d = sew_code(wide);
    uop.eew_a = sew_code(wide);
    uop.eew_b = sew_code(in.sew);
    uop.mask_dst = is_mask_logic(op) || is_mask_set(op);
    uop.vl = VL_W'(in.vl);
    uop.vstart = '0;
    uop.vm = in.vm;
    uop.vta = in.vta;
    uop.vma = in.vma;
    uop.src_a = vs1_is_vector(in) ? SRC_VEC : (scalar_form(in) ? SRC_SCALAR : SRC_NONE);
    uop.vd = VREG_W'(in.vd);
    uop.vs1 = VREG_W'(encode(in) >> 15);
    uop.vs2 = VREG_W'(in.vs2);
    unique case (op_table[in.entry].funct3)
      IVX, MVX: uop.scalar = in.rs1;
      IVI: uop.scalar = 64'(in.vs1);
      FVF: uop.scalar = fp_scalar(in.rs1, in.sew);
      default: uop.scalar = '0;
    endcase
    uop.frm  = frm_e'(in.frm);
    uop.vxrm = vxrm_e'($urandom_range(3, 0));

    if (!in.vm) uop.rd_groups |= mask_groups(in, 0);
    if (is_reduction(op)) begin
      uop.wr_groups = element_groups(in.vd);
      uop.rd_groups |= reg_groups(in.vs2, in.lmul_log) | element_groups(in.vs1);
    end else if (op == PERM_RGATHEREI16) begin
      uop.wr_groups = reg_groups(in.vd, in.lmul_log);
      uop.rd_groups |= reg_groups(in.vs2, in.lmul_log);
      uop.rd_groups |= reg_groups(in.vs1, in.lmul_log + 4 - log2_int(in.sew));
    end else if (op == PERM_COMPRESS) begin
      uop.wr_groups = reg_groups(in.vd, in.lmul_log);
      uop.rd_groups |= reg_groups(in.vs2, in.lmul_log) | mask_groups(in, in.vs1);
    end else if (op inside {[PERM_SLIDEUP : PERM_RGATHER]}) begin
      uop.wr_groups = reg_groups(in.vd, in.lmul_log);
      uop.rd_groups |= reg_groups(in.vs2, in.lmul_log);
      if (vs1_is_vector(in)) uop.rd_groups |= reg_groups(in.vs1, in.lmul_log);
    end else if (is_mask_logic(op)) begin
      uop.wr_groups = mask_groups(in, in.vd);
      uop.rd_groups |= mask_groups(in, in.vs2) | mask_groups(in, in.vs1);
    end else if (is_mask_set(op)) begin
      uop.wr_groups = mask_groups(in, in.vd);
      uop.rd_groups |= mask_groups(in, in.vs2);
    end else if (op == PERM_IOTA) begin
      uop.wr_groups = reg_groups(in.vd, in.lmul_log);
      uop.rd_groups |= mask_groups(in, in.vs2);
    end else if (op == PERM_ID) begin
      uop.wr_groups = reg_groups(in.vd, in.lmul_log);
    end else if (op inside {PERM_CPOP, PERM_FIRST}) begin
      uop.rd_groups |= mask_groups(in, in.vs2);
    end else if (op inside {PERM_MV_X_S, PERM_FMV_F_S}) begin
      uop.rd_groups |= element_groups(in.vs2);
    end else begin
      uop.wr_groups = element_groups(in.vd);
    end
    return uop;
  endfunction

  // Expected write enables, from the registers before the instruction

  function automatic bit old_bit(int vreg, int index);
    return model.vreg[vreg][index];
  endfunction

  function automatic void enable_element(int s, int vreg, int index, int width);
    for (int b = 0; b < width; b++) exp_en[s][vreg*VLEN+index*width+b] = 1'b1;
  endfunction

  function automatic void expect_enables(int s, insn_t in);
    perm_op_e op = in.op;
    longint unsigned offset = op_table[in.entry].funct3 == IVI ? 64'(in.vs1) : in.rs1;
    int packed_count = 0;
    foreach (exp_en[s][i]) exp_en[s][i] = 1'b0;
    if (in.vl == 0) return;

    if (is_reduction(op)) begin
      enable_element(s, in.vd, 0, is_wide_reduction(op) ? 2 * in.sew : in.sew);
      return;
    end
    if (op inside {PERM_MV_S_X, PERM_FMV_S_F}) begin
      enable_element(s, in.vd, 0, in.sew);
      return;
    end
    for (int i = 0; i < in.vl; i++) begin
      bit active = in.vm || old_bit(0, i);
      if (op == PERM_COMPRESS) begin
        if (old_bit(in.vs1, i)) enable_element(s, in.vd, packed_count++, in.sew);
      end else if (is_mask_logic(op)) begin
        exp_en[s][in.vd*VLEN+i] = 1'b1;
      end else if (is_mask_set(op)) begin
        if (active) exp_en[s][in.vd*VLEN+i] = 1'b1;
      end else if (op inside {PERM_CPOP, PERM_FIRST, PERM_MV_X_S, PERM_FMV_F_S}) begin
        return;
      end else if (op == PERM_SLIDEUP) begin
        if (active && longint'(i) >= offset) enable_element(s, in.vd, i, in.sew);
      end else if (active) begin
        enable_element(s, in.vd, i, in.sew);
      end
    end
  endfunction

  // Register file behaviour

  function automatic logic [GROUP_W-1:0] read_group(int group);
    logic [GROUP_W-1:0] data;
    for (int k = 0; k < GroupBytes; k++) data[8*k+:8] = tb_vrf[group*GroupBytes+k];
    return data;
  endfunction

  // Narrow source elements of one part, each placed at its wide position
  function automatic logic [GROUP_W-1:0] spread(logic [GROUP_W-1:0] raw, opnd_sel_t sel);
    logic [GROUP_W-1:0] result = '0;
    int src_bits = 8 << sel.eew;
    int dst_bits = src_bits << sel.ratio;
    int count = (GroupBits / src_bits) >> sel.ratio;
    if (sel.ratio == 0) return raw;
    for (int k = 0; k < count; k++) begin
      bit [63:0] value = 0;
      for (int b = 0; b < src_bits; b++) value[b] = raw[(int'(sel.part)*count+k)*src_bits+b];
      if (sel.sext) value = sext(value, src_bits);
      for (int b = 0; b < dst_bits; b++) result[k*dst_bits+b] = value[b];
    end
    return result;
  endfunction

  function automatic logic [GROUP_W-1:0] operand(opnd_sel_t sel, ref logic [GROUP_W-1:0] held);
    if (!sel.valid) return '0;
    if (sel.read) held = read_group(int'(sel.group));
    return spread(held, sel);
  endfunction

  // Scoreboard rule for a request of one slot against every older slot
  function automatic bit request_clear(op_req_t r);
    int s = int'(r.slot);
    if (!slot_valid[s]) return 1'b1;
    for (int t = 0; t < NUM_SLOTS; t++) begin
      if (!slot_valid[t] || t == s || slot_age[t] > slot_age[s]) continue;
      if (r.a.valid && r.a.read && slot_dst[t][r.a.group] && !slot_written[t][r.a.group]) return 0;
      if (r.b.valid && r.b.read && slot_dst[t][r.b.group] && !slot_written[t][r.b.group]) return 0;
      if (r.mask_valid) begin
        int g = int'(r.mask_base) / GroupBits;
        if (slot_dst[t][g] && !slot_written[t][g]) return 0;
      end
      if (r.dst_valid) begin
        if (slot_dst[t][r.dst_group] && !slot_written[t][r.dst_group]) return 0;
        if (slot_rd_pend[t][r.dst_group]) return 0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void check_source(int s, opnd_sel_t sel, string name);
    if (!sel.valid || !sel.read) return;
    if (!slot_src[s][sel.group])
      fail($sformatf(
           "slot %0d reads group %0d in operand %s outside its rd_groups: %s",
           s,
           sel.group,
           name,
           describe(
               slot_insn[s]
           )
           ));
    if (sel.last && unordered_reader(slot_insn[s].op))
      fail($sformatf(
           "slot %0d sets last on group %0d in operand %s: %s",
           s,
           sel.group,
           name,
           describe(
               slot_insn[s]
           )
           ));
  endfunction

  function automatic void accept_request(op_req_t r);
    opnd_entry_t entry;
    int s = int'(r.slot);
    if (!slot_valid[s]) fail($sformatf("request from idle slot %0d", s));
    if (r.c.valid) fail($sformatf("slot %0d requests operand c: %s", s, describe(slot_insn[s])));
    if (r.a.valid && (r.a.ratio != 0 || !r.a.read))
      fail($sformatf("slot %0d spreads or reuses operand a: %s", s, describe(slot_insn[s])));
    if (r.b.valid && r.b.ratio > 1)
      fail($sformatf("slot %0d spreads operand b by ratio %0d", s, r.b.ratio));
    check_source(s, r.a, "a");
    check_source(s, r.b, "b");

    // Reductions and slide-ups read vs2 once per group, in group order, so a
    // consumer can chain on them
    if (r.b.valid && r.b.read && (is_reduction(
            slot_insn[s].op
        ) || slot_insn[s].op inside {PERM_SLIDEUP, PERM_SLIDE1UP, PERM_FSLIDE1UP})) begin
      if (int'(r.b.group) <= slot_last_source[s])
        fail($sformatf(
             "slot %0d reads vs2 group %0d after group %0d: %s",
             s,
             r.b.group,
             slot_last_source[s],
             describe(
                 slot_insn[s]
             )
             ));
      slot_last_source[s] = int'(r.b.group);
    end
    if (r.mask_valid) begin
      int g = int'(r.mask_base) / GroupBits;
      if (!slot_src[s][g])
        fail($sformatf("slot %0d reads mask group %0d outside its rd_groups", s, g));
    end
    if (r.dst_valid) begin
      if (!slot_dst[s][r.dst_group])
        fail($sformatf(
             "slot %0d claims group %0d outside its wr_groups: %s",
             s,
             r.dst_group,
             describe(
                 slot_insn[s]
             )
             ));
      slot_claimed[s][r.dst_group] = 1'b1;
    end

    entry.data = '0;
    entry.data.slot = r.slot;
    entry.data.ctx = r.ctx;
    entry.data.a = operand(r.a, held_a);
    entry.data.b = operand(r.b, held_b);
    if (r.mask_valid) begin
      int block_end = (int'(r.mask_base) / MASK_STEP_W + 1) * MASK_STEP_W;
      for (int k = 0; k < MASK_STEP_W; k++) begin
        int position = int'(r.mask_base) + k;
        entry.data.mask[k] = position < block_end ? tb_vrf[position/8][position%8] : 1'b0;
      end
    end
    entry.ready_cycle = cycle + 1 + $urandom_range(opnd_delay_max, 0);
    opnd_queue.push_back(entry);

    if (r.a.valid && r.a.last) slot_rd_pend[s][r.a.group] = 1'b0;
    if (r.b.valid && r.b.last) slot_rd_pend[s][r.b.group] = 1'b0;
    if (r.mask_valid && r.mask_last) slot_rd_pend[s][int'(r.mask_base)/GroupBits] = 1'b0;
  endfunction

  function automatic void write_bit(int s, int position, bit value);
    if (!exp_en[s][position])
      fail($sformatf(
           "slot %0d wrote bit %0d (v%0d byte %0d) outside its active body: %s",
           s,
           position,
           position / VLEN,
           (position / 8) % VLENB,
           describe(
               slot_insn[s]
           )
           ));
    if (exp_vrf[s][position/8][position%8] != value)
      fail($sformatf(
           "slot %0d bit %0d (v%0d byte %0d) is %0d, expected %0d (byte %02x expected): %s",
           s,
           position,
           position / VLEN,
           (position / 8) % VLENB,
           value,
           !value,
           exp_vrf[s][position/8],
           describe(
               slot_insn[s]
           )
           ));
    got_en[s][position] = 1'b1;
    tb_vrf[position/8][position%8] = value;
  endfunction

  function automatic void accept_write(wr_req_t w);
    int s = int'(w.slot);
    int base = int'(w.group) * GroupBits;
    if (!slot_valid[s]) fail($sformatf("write from idle slot %0d", s));
    if (!slot_dst[s][w.group])
      fail($sformatf("slot %0d wrote group %0d outside vd: %s", s, w.group, describe(slot_insn[s])
           ));
    if (!slot_claimed[s][w.group])
      fail($sformatf(
           "slot %0d wrote group %0d without a request naming it as destination: %s",
           s,
           w.group,
           describe(
               slot_insn[s]
           )
           ));
    if (slot_written[s][w.group])
      fail($sformatf(
           "slot %0d wrote group %0d after its last write: %s", s, w.group, describe(slot_insn[s])
           ));
    slot_touched[s][w.group] = 1'b1;
    writes_seen++;
    unique case (w.kind)
      WR_FULL: begin
        for (int p = 0; p < GroupBytes; p++) begin
          if (w.be[p]) for (int b = 0; b < 8; b++) write_bit(s, base + 8 * p + b, w.data[8*p+b]);
        end
      end
      WR_NARROW: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (w.be[8*lane+4+:4] != '0) fail("narrow write enables the upper half of a lane");
          for (int t = 0; t < 4; t++) begin
            int p = 16 * int'(w.half) + 4 * lane + t;
            if (w.be[8*lane+t])
              for (int b = 0; b < 8; b++) write_bit(s, base + 8 * p + b, w.data[64*lane+8*t+b]);
          end
        end
      end
      WR_MASK: begin
        if (w.bit_offset % 4 != 0) fail($sformatf("mask write at bit offset %0d", w.bit_offset));
        for (int k = 0; k < 32; k++) begin
          if (w.be[k]) begin
            if (int'(w.bit_offset) + k >= GroupBits) fail("mask write runs past its group");
            write_bit(s, base + int'(w.bit_offset) + k, w.data[k]);
          end
        end
      end
      default: fail("unknown write kind");
    endcase
    if (w.last) slot_written[s][w.group] = 1'b1;
  endfunction

  function automatic int oldest_slot();
    int oldest = -1;
    for (int t = 0; t < NUM_SLOTS; t++)
    if (slot_valid[t] && (oldest < 0 || slot_age[t] < slot_age[oldest])) oldest = t;
    return oldest;
  endfunction

  function automatic void accept_completion(cpl_t c);
    int s = int'(c.slot);
    insn_t in = slot_insn[s];
    if (!slot_valid[s]) fail($sformatf("completion from idle slot %0d", s));
    if (s != oldest_slot() && !any_order)
      fail($sformatf("slot %0d completed ahead of slot %0d: %s", s, oldest_slot(), describe(in)));
    if (c.fflags != slot_resp[s].fflags)
      fail($sformatf(
           "slot %0d completed with fflags %05b, expected %05b: %s",
           s,
           c.fflags,
           slot_resp[s].fflags,
           describe(
               in
           )
           ));
    if (c.vxsat) fail($sformatf("slot %0d completed with vxsat: %s", s, describe(in)));
    if (c.scalar != slot_resp[s].scalar)
      fail($sformatf(
           "slot %0d completed with scalar %h, expected %h: %s",
           s,
           c.scalar,
           slot_resp[s].scalar,
           describe(
               in
           )
           ));
    if ((slot_touched[s] & ~slot_written[s]) != '0)
      fail($sformatf(
           "slot %0d completed with groups %h written without a last write: %s",
           s,
           slot_touched[s] & ~slot_written[s],
           describe(
               in
           )
           ));
    for (int position = 0; position < VrfBits; position++) begin
      if (exp_en[s][position] != got_en[s][position])
        fail($sformatf(
             "slot %0d completed with bit %0d (v%0d byte %0d) %s: %s",
             s,
             position,
             position / VLEN,
             (position / 8) % VLENB,
             exp_en[s][position] ? "unwritten" : "written",
             describe(
                 in
             )
             ));
    end
    slot_valid[s] = 1'b0;
    slot_reserved[s] = 1'b0;
    completed++;
  endfunction

  function automatic void accept_dispatch();
    int s = pending_slot;
    issue_req_t req;
    expect_enables(s, pending_insn);
    set_model_config(pending_insn);
    req = '0;
    req.insn = pending_insn.insn;
    req.rs1 = pending_insn.rs1;
    req.frm = pending_insn.frm;
    slot_resp[s] = model.step(req);
    if (slot_resp[s].trap) fail($sformatf("model traps on %s", describe(pending_insn)));
    foreach (exp_vrf[s][i]) exp_vrf[s][i] = model.vreg[i/VLENB][8*(i%VLENB)+:8];
    for (int i = 0; i < VrfBits; i++) got_en[s][i] = 1'b0;
    slot_valid[s] = 1'b1;
    slot_age[s] = dispatch_age++;
    slot_dst[s] = disp.uop.wr_groups;
    slot_src[s] = disp.uop.rd_groups;
    slot_rd_pend[s] = disp.uop.rd_groups;
    slot_claimed[s] = '0;
    slot_written[s] = '0;
    slot_touched[s] = '0;
    slot_last_source[s] = -1;
    slot_insn[s] = pending_insn;
    op_count[pending_insn.entry]++;
    dispatched++;
  endfunction

  // Fresh indices below twice VLMAX for a gather, written while the unit is idle
  function automatic void tame_indices(insn_t in);
    int width = in.op == PERM_RGATHEREI16 ? 16 : in.sew;
    int count = vlmax_of(in.sew, in.lmul_log);
    for (int i = 0; i < count; i++) begin
      bit [63:0] index = 64'($urandom_range(2 * count - 1, 0));
      model.write_elem(in.vs1, i, width, index);
    end
    foreach (tb_vrf[i]) tb_vrf[i] = model.vreg[i/VLENB][8*(i%VLENB)+:8];
  endfunction

  // What is still waiting, printed by the watchdog
  function automatic void report_waiting();
    $display("waiting at cycle %0d: %0d of %0d dispatched, %0d completed", cycle, dispatched,
             num_insns, completed);
    for (int t = 0; t < NUM_SLOTS; t++) begin
      if (!slot_valid[t]) continue;
      $display("  slot %0d (age %0d): %s", t, slot_age[t], describe(slot_insn[t]));
      $display("    written %h touched %h claimed %h rd_pend %h", slot_written[t], slot_touched[t],
               slot_claimed[t], slot_rd_pend[t]);
    end
    if (disp_valid) $display("  dispatch waiting: %s", describe(pending_insn));
    if (rq_valid)
      $display(
          "  request waiting: slot %0d a %p b %p mask %0d dst %0d/%0d, scoreboard %s",
          rq.slot,
          rq.a,
          rq.b,
          rq.mask_valid,
          rq.dst_valid,
          rq.dst_group,
          request_clear(
              rq
          ) ? "clear" : "blocked"
      );
    $display("  operands queued %0d, write valid %0d", opnd_queue.size(), wr_valid);
  endfunction

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
      $fatal(1);
    end
  endfunction

  // Sample every handshake at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (trace) begin
        if (disp_valid && disp_ready)
          $display("%0d dispatch slot %0d: %s", cycle, pending_slot, describe(pending_insn));
        if (rq_valid && rq_ready)
          $display(
              "%0d request slot %0d a %0d/%0d/%0d/%0d b %0d/%0d/%0d/%0d r%0d p%0d mask %0d/%0d/%0d dst %0d/%0d",
              cycle,
              rq.slot,
              rq.a.valid,
              rq.a.read,
              rq.a.group,
              rq.a.last,
              rq.b.valid,
              rq.b.read,
              rq.b.group,
              rq.b.last,
              rq.b.ratio,
              rq.b.part,
              rq.mask_valid,
              rq.mask_base,
              rq.mask_last,
              rq.dst_valid,
              rq.dst_group
          );
        if (wr_valid && wr_ready)
          $display(
              "%0d write slot %0d group %0d kind %s offset %0d be %h last %0d",
              cycle,
              wr.slot,
              wr.group,
              wr.kind.name(),
              wr.bit_offset,
              wr.be,
              wr.last
          );
        if (cpl_valid)
          $display(
              "%0d complete slot %0d fflags %05b scalar %h", cycle, cpl.slot, cpl.fflags, cpl.scalar
          );
      end

      // Payload held while valid waits for ready
      if (rq_waiting && (!rq_valid || rq != rq_before)) fail("request changed while waiting");
      if (wr_waiting && (!wr_valid || wr != wr_before)) fail("write changed while waiting");
      rq_waiting = rq_valid && !rq_ready;
      rq_before  = rq;
      wr_waiting = wr_valid && !wr_ready;
      wr_before  = wr;

      if (rq_valid && rq_ready) accept_request(rq);
      if (wr_valid && wr_ready) accept_write(wr);
      if (cpl_valid) accept_completion(cpl);
      if (disp_valid && disp_ready) begin
        accept_dispatch();
        disp_taken = 1'b1;
      end
      if (opnd_valid && opnd_ready) begin
        void'(opnd_queue.pop_front());
        opnd_taken = 1'b1;
      end
      if ((rq_valid && rq_ready) || (wr_valid && wr_ready) || cpl_valid ||
          (disp_valid && disp_ready) || (opnd_valid && opnd_ready))
        last_progress = cycle;
      if (cycle > CycleLimit || cycle - last_progress > StallLimit) begin
        report_waiting();
        fail(cycle > CycleLimit ? "cycle limit reached" : "no progress");
      end
    end
  end

  // Drive the inputs at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (disp_taken) begin
        disp_valid <= 1'b0;
        disp_taken = 1'b0;
      end else if (!disp_valid && dispatched < num_insns && chance(disp_pct)) begin
        int free_slots[$];
        bit idle;
        free_slots.delete();
        idle = 1'b1;
        for (int t = 0; t < NUM_SLOTS; t++) begin
          if (!slot_reserved[t]) free_slots.push_back(t);
          if (slot_valid[t]) idle = 1'b0;
        end
        if (free_slots.size() > 0) begin
          pending_slot = free_slots[$urandom_range(free_slots.size()-1, 0)];
          pending_insn = directed.size() > 0 ? directed.pop_front() : random_insn();
          if (idle && pending_insn.op inside {PERM_RGATHER, PERM_RGATHEREI16} && vs1_is_vector(
                  pending_insn
              ) && chance(
                  tame_pct
              ))
            tame_indices(pending_insn);
          slot_reserved[pending_slot] = 1'b1;
          disp_valid <= 1'b1;
          disp.slot  <= SLOT_W'(pending_slot);
          disp.uop   <= to_uop(pending_insn);
        end
      end

      rq_ready <= rq_valid && chance(rq_pct) && request_clear(rq);
      wr_ready <= chance(wr_pct);

      if (!opnd_valid || opnd_taken) begin
        opnd_taken = 1'b0;
        if (opnd_queue.size() > 0 && opnd_queue[0].ready_cycle <= cycle && chance(opnd_pct)) begin
          opnd_valid <= 1'b1;
          opnd <= opnd_queue[0].data;
        end else begin
          opnd_valid <= 1'b0;
        end
      end
    end
  end

  // Full, empty and random selections at every SEW and LMUL, each at VLMAX
  // and at a shorter vl
  function automatic void add_compress_cases();
    foreach (config_sew[c]) begin
      int sew = config_sew[c];
      int lmul_log = config_lmul[c];
      int vlmax = vlmax_of(sew, lmul_log);
      int vl = vlmax > 1 ? $urandom_range(vlmax - 1, 1) : 1;
      directed.push_back(make_insn("vmxnor.mm", sew, lmul_log, vlmax, 3, 3, 3));
      directed.push_back(make_insn("vcompress.vm", sew, lmul_log, vlmax, 8, 16, 3));
      directed.push_back(make_insn("vcompress.vm", sew, lmul_log, vl, 16, 8, 3));
      directed.push_back(make_insn("vmxor.mm", sew, lmul_log, vlmax, 4, 4, 4));
      directed.push_back(make_insn("vcompress.vm", sew, lmul_log, vlmax, 16, 8, 4));
      directed.push_back(make_insn("vcompress.vm", sew, lmul_log, vlmax, 8, 24, 1));
      directed.push_back(make_insn("vcompress.vm", sew, lmul_log, vl, 24, 16, 2));
    end
  endfunction

  // Edge cases of each engine at every SEW and LMUL, dispatched ahead of the
  // random stream of the engine tests
  function automatic void add_edge_cases(engine_e engine);
    foreach (config_sew[c]) begin
      int sew = config_sew[c];
      int lmul_log = config_lmul[c];
      int vlmax = vlmax_of(sew, lmul_log);
      bit fp = sew >= 16;
      bit widen = sew == 16 || sew == 32;
      bit [63:0] offsets[5] = '{64'd0, 64'd1, 64'(vlmax - 1), 64'(vlmax), 64'h8000_0000_0000_0000};
      unique case (engine)
        ENGINE_RED: begin
          directed.push_back(make_insn("vredsum.vs", sew, lmul_log, vlmax, 1, 8, 2));
          directed.push_back(make_insn("vredmax.vs", sew, lmul_log, 1, 1, 16, 1));
          if (widen) directed.push_back(make_insn("vwredsum.vs", sew, lmul_log, vlmax, 3, 8, 4));
          if (fp) begin
            directed.push_back(make_insn("vfredusum.vs", sew, lmul_log, vlmax, 3, 16, 4));
            directed.push_back(make_insn("vfredosum.vs", sew, lmul_log, 1, 5, 8, 6));
          end
          if (widen) directed.push_back(make_insn("vfwredusum.vs", sew, lmul_log, vlmax, 5, 8, 6));

          // No active element, with v0 cleared
          directed.push_back(make_insn("vmxor.mm", sew, lmul_log, vlmax, 0, 0, 0));
          directed.push_back(make_insn("vredmaxu.vs", sew, lmul_log, vlmax, 7, 8, 7, '0, 1'b0));
          if (fp) begin
            directed.push_back(make_insn("vfredusum.vs", sew, lmul_log, vlmax, 7, 16, 7, '0, 1'b0));
            directed.push_back(make_insn("vfredmin.vs", sew, lmul_log, vlmax, 6, 16, 6, '0, 1'b0));
          end
          if (widen)
            directed.push_back(make_insn("vfwredosum.vs", sew, lmul_log, vlmax, 5, 8, 5, '0, 1'b0));
        end
        ENGINE_MOVE: begin
          foreach (offsets[k]) begin
            bit [63:0] offset = offsets[k];
            directed.push_back(make_insn("vslideup.vx", sew, lmul_log, vlmax, 8, 16, 0, offset));
            directed.push_back(make_insn("vslidedown.vx", sew, lmul_log, vlmax, 8, 16, 0, offset));
            directed.push_back(make_insn("vrgather.vx", sew, lmul_log, vlmax, 16, 8, 0, offset));
          end
          directed.push_back(make_insn("vslideup.vi", sew, lmul_log, vlmax, 16, 24, 31));
          directed.push_back(make_insn("vslidedown.vi", sew, lmul_log, vlmax, 16, 16, 31));
          directed.push_back(make_insn("vslide1up.vx", sew, lmul_log, vlmax, 24, 8, 0, '1));
          directed.push_back(make_insn("vslide1down.vx", sew, lmul_log, 1, 24, 8, 0, '1));
          directed.push_back(make_insn("vrgather.vi", sew, lmul_log, vlmax, 8, 24, 0));
        end
        ENGINE_MASK: begin
          directed.push_back(make_insn("vmxnor.mm", sew, lmul_log, vlmax, 1, 1, 1));
          directed.push_back(make_insn("vmxor.mm", sew, lmul_log, vlmax, 2, 2, 2));
          directed.push_back(make_insn("vcpop.m", sew, lmul_log, vlmax, 0, 1, 0));
          directed.push_back(make_insn("vfirst.m", sew, lmul_log, vlmax, 0, 2, 0));
          directed.push_back(make_insn("vmsbf.m", sew, lmul_log, vlmax, 3, 2, 0));
          directed.push_back(make_insn("vmsof.m", sew, lmul_log, vlmax, 4, 1, 0));
          directed.push_back(make_insn("vmsif.m", sew, lmul_log, vlmax, 5, 2, 0, '0, 1'b0));
          directed.push_back(make_insn("viota.m", sew, lmul_log, vlmax, 8, 1, 0));
          directed.push_back(make_insn("vid.v", sew, lmul_log, vlmax, 16, 0, 0, '0, 1'b0));
        end
        default: begin
          directed.push_back(make_insn("vmv.s.x", sew, lmul_log, 1, 8, 0, 0, '1));
          directed.push_back(make_insn("vmv.x.s", sew, lmul_log, 0, 0, 8, 0));
          directed.push_back(make_insn("vmv.s.x", sew, lmul_log, 0, 9, 0, 0, 64'd5));
          if (fp) begin
            directed.push_back(make_insn("vfmv.s.f", sew, lmul_log, vlmax, 10, 0, 0, 64'd1));
            directed.push_back(make_insn("vfmv.f.s", sew, lmul_log, 0, 0, 10, 0));
          end
        end
      endcase
    end
  endfunction

  function automatic void set_engines(bit red, bit move, bit mask, bit scalar);
    engines.delete();
    if (red) engines[ENGINE_RED] = 1'b1;
    if (move) engines[ENGINE_MOVE] = 1'b1;
    if (mask) engines[ENGINE_MASK] = 1'b1;
    if (scalar) engines[ENGINE_SCALAR] = 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("skip=%s", skipped)) skipped = "";
    // +any_order drops the program-order check of completions, to look past an ordering fault
    any_order = $test$plusargs("any_order");
    void'($urandom(seed));

    num_insns = 300;
    disp_pct = 70;
    rq_pct = 75;
    opnd_pct = 75;
    opnd_delay_max = 3;
    wr_pct = 75;
    vl_zero_pct = 3;
    tame_pct = 80;
    set_engines(1, 1, 1, 1);
    unique case (test_name)
      "reduce": set_engines(1, 0, 0, 0);
      "move": set_engines(0, 1, 0, 0);
      "mask": set_engines(0, 0, 1, 0);
      "scalar": begin
        set_engines(0, 0, 0, 1);
        num_insns = 200;
      end
      "vl0": vl_zero_pct = 50;
      "compress": ;
      "random": begin
        num_insns = 500;
        disp_pct = $urandom_range(100, 40);
        rq_pct = $urandom_range(100, 30);
        opnd_pct = $urandom_range(100, 30);
        wr_pct = $urandom_range(100, 30);
        opnd_delay_max = $urandom_range(6, 0);
      end
      "stall": begin
        rq_pct = 25;
        opnd_pct = 25;
        wr_pct = 20;
        opnd_delay_max = 8;
      end
      "stream": begin
        disp_pct = 100;
        rq_pct = 100;
        opnd_pct = 100;
        wr_pct = 100;
        opnd_delay_max = 0;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    // +sew=<bits> and +lmul_log=<n> narrow the configurations, for reproducing a failure
    if (!$value$plusargs("sew=%d", only_sew)) only_sew = 0;
    if (!$value$plusargs("lmul_log=%d", only_lmul_log)) only_lmul_log = 99;
    for (int sew = 8; sew <= 64; sew *= 2)
    for (int lmul_log = -3; lmul_log <= 3; lmul_log++)
    if ((64 << (lmul_log + 3)) >= sew * 8 && (only_sew == 0 || only_sew == sew) &&
            (only_lmul_log == 99 || only_lmul_log == lmul_log)) begin
      config_sew.push_back(sew);
      config_lmul.push_back(lmul_log);
    end
    config_next = $urandom_range(config_sew.size() - 1, 0);
    foreach (op_table[k]) op_count.push_back(0);

    model = new();
    if (test_name == "compress") begin
      add_compress_cases();
      num_insns = directed.size();
    end
    if (test_name inside {"reduce", "move", "mask", "scalar"}) begin
      foreach (engines[engine]) add_edge_cases(engine);
      num_insns += directed.size();
    end
    for (int r = 0; r < NUM_VREGS; r++) model.vreg[r] = {16{$urandom}};
    foreach (tb_vrf[i]) tb_vrf[i] = model.vreg[i/VLENB][8*(i%VLENB)+:8];

    disp_valid = 1'b0;
    disp = '0;
    rq_ready = 1'b0;
    opnd_valid = 1'b0;
    opnd = '0;
    wr_ready = 1'b0;
    cycle = 0;
    last_progress = 0;
    dispatched = 0;
    completed = 0;
    dispatch_age = 0;
    disp_taken = 1'b0;
    opnd_taken = 1'b0;
    writes_seen = 0;
    rq_waiting = 1'b0;
    wr_waiting = 1'b0;
    failed = 1'b0;
    foreach (slot_valid[t]) begin
      slot_valid[t] = 1'b0;
      slot_reserved[t] = 1'b0;
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    wait (completed == num_insns);
    repeat (20) @(posedge clk);

    if (wr_valid || cpl_valid || rq_valid || opnd_queue.size() != 0)
      fail("traffic after the last completion");
    foreach (tb_vrf[i]) begin
      if (tb_vrf[i] != model.vreg[i/VLENB][8*(i%VLENB)+:8])
        fail($sformatf(
             "final v%0d byte %0d is %02x, expected %02x",
             i / VLENB,
             i % VLENB,
             tb_vrf[i],
             model.vreg[i/VLENB][8*(i%VLENB)+:8]
             ));
    end

    foreach (op_table[k])
    if (engines.exists(op_table[k].engine) && !is_skipped(op_table[k].name) && op_count[k] == 0)
      $display("note: %s was not drawn", op_table[k].name);
    $display("%0d instructions, %0d writes, %0d cycles", completed, writes_seen, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
