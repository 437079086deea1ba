// Instruction decode and legality checks against the running vector CSRs. One
// instruction per cycle becomes a micro-op, the register ranges it touches and,
// for vset* and the CSR instructions, the new CSR values. The legality rules
// are those of Spike in its default configuration.
`include "mvu_assert.svh"

module mvu_issue_decode
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  issue_req_t req_i,
    input  csr_state_t csr_i,
    input  logic       vxsat_i,
    output dec_t       dec_o,
    output logic       waits_retire_o
);

  // Major opcodes
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcOpV = 7'b1010111;
  localparam logic [6:0] OpcSystem = 7'b1110011;

  // Register number helpers
  function automatic int lmul_log2(input vlmul_e lmul);
    case (lmul)
      LMUL_1:  return 0;
      LMUL_2:  return 1;
      LMUL_4:  return 2;
      LMUL_8:  return 3;
      LMUL_F8: return -3;
      LMUL_F4: return -2;
      LMUL_F2: return -1;
      default: return 4;
    endcase
  endfunction

  function automatic int regs_of(input int emul);
    return (emul <= 0) ? 1 : (1 << emul);
  endfunction

  function automatic logic aligned(input logic [VREG_W-1:0] vreg, input int emul);
    return (vreg & VREG_W'(regs_of(emul) - 1)) == '0;
  endfunction

  function automatic logic overlap(input int a, input int a_size, input int b, input int b_size);
    return (a < b + b_size) && (b < a + a_size);
  endfunction

  // Widening overlap rule
  function automatic logic overlap_widen(input int a, input int a_size, input int b,
                                         input int b_size);
    if (a < b && overlap(a, a_size, b, b_size) && !overlap(a, a_size, b + b_size, b_size)) begin
      return 1'b0;
    end
    return overlap(a, a_size, b, b_size);
  endfunction

  function automatic logic emul_ok(input int emul);
    return emul >= -3 && emul <= 3;
  endfunction

  function automatic reg_range_t make_range(input logic [VREG_W-1:0] base, input int emul,
                                            input int fields);
    reg_range_t range;
    range.valid = 1'b1;
    range.base  = base;
    range.count = RANGE_COUNT_W'(fields * regs_of(emul));
    range.half  = emul < 0;
    return range;
  endfunction

  function automatic vsew_e sew_add(input vsew_e sew, input int delta);
    int value;
    value = int'(sew) + delta;
    if (value < 0) value = 0;
    if (value > 3) value = 3;
    return vsew_e'(value);
  endfunction

  function automatic vlmul_e lmul_of_regs(input logic [2:0] nf);
    case (nf)
      3'd1:    return LMUL_2;
      3'd3:    return LMUL_4;
      3'd7:    return LMUL_8;
      default: return LMUL_1;
    endcase
  endfunction

  function automatic logic [XLEN-1:0] vtype_value(input vtype_t vtype);
    logic [XLEN-1:0] value;
    value = '0;
    value[XLEN-1] = vtype.vill;
    value[7] = vtype.vma;
    value[6] = vtype.vta;
    value[5] = vtype.sew_rsvd;
    value[4:3] = vtype.sew;
    value[2:0] = vtype.lmul;
    return value;
  endfunction

  // Instruction fields
  logic [31:0] insn;
  logic [ 6:0] opcode;
  logic [4:0] vd, vs1, vs2;
  logic [2:0] funct3;
  logic vm;
  logic [2:0] nf;
  mop_e mop;
  logic [11:0] csr_addr;

  assign insn = req_i.insn;
  assign opcode = insn[6:0];
  assign vd = insn[11:7];
  assign funct3 = insn[14:12];
  assign vs1 = insn[19:15];
  assign vs2 = insn[24:20];
  assign vm = insn[25];
  assign nf = insn[31:29];
  assign mop = mop_e'(insn[27:26]);
  assign csr_addr = insn[31:20];

  // Running vtype
  int lmul, sew;
  logic vill;

  assign lmul = lmul_log2(csr_i.vtype.lmul);
  assign sew  = int'(csr_i.vtype.sew);
  assign vill = csr_i.vtype.vill;

  // Shape from the opcode tables
  shape_t shape;
  logic known;
  entry_kind_e kind;
  unit_e unit;
  logic [OP_W-1:0] op;
  fmt_e fmt;
  scal_e scal;
  logic vs1_vec, vs2_vec, reads_vd, is_fp, mask_dst, slide_over;
  logic [3:0] sew_set;
  int d_rel, a_rel, b_rel;
  logic is_mem, is_load, is_ff;
  umop_e umop;
  int mem_eew;

  mvu_issue_optable u_optable (
      .opcode_i(opcode),
      .insn_i  (insn[31:12]),
      .shape_o (shape)
  );

  assign known = shape.known;
  assign kind = shape.kind;
  assign unit = shape.unit;
  assign op = shape.op;
  assign fmt = shape.fmt;
  assign scal = shape.scal;
  assign vs1_vec = shape.vs1_vec;
  assign vs2_vec = shape.vs2_vec;
  assign reads_vd = shape.reads_vd;
  assign is_fp = shape.is_fp;
  assign mask_dst = shape.mask_dst;
  assign slide_over = shape.slide_over;
  assign sew_set = shape.sew_set;
  assign d_rel = int'($signed(shape.d_rel));
  assign a_rel = int'($signed(shape.a_rel));
  assign b_rel = int'($signed(shape.b_rel));
  assign is_mem = shape.is_mem;
  assign is_load = shape.is_load;
  assign is_ff = shape.is_ff;
  assign umop = shape.umop;
  assign mem_eew = int'(shape.mem_eew);

  // Operand EMULs
  int emul_d, emul_a, emul_b, emul_mem;
  int mem_fields;
  int whole_regs;

  assign emul_d = lmul + d_rel;
  assign emul_a = lmul + a_rel;
  assign emul_b = lmul + b_rel;
  assign emul_mem = (umop == UMOP_MASK) ? 0 : (mem_eew - sew + lmul);
  assign mem_fields = int'(nf) + 1;
  assign whole_regs = int'(nf) + 1;

  // v0 rule for masked writes
  logic vm_ok;
  assign vm_ok = vm || (vd != '0);

  // Indexed load field overlap
  function automatic logic index_field_ok(input int field, input logic [VREG_W-1:0] dest,
                                          input logic [VREG_W-1:0] index, input int data_emul,
                                          input int index_emul, input int index_eew,
                                          input int data_eew, input int fields);
    int   field_reg;
    logic ok;
    field_reg = int'(dest) + field * regs_of(data_emul);
    ok = 1'b1;
    if (field < fields) begin
      if (index_eew > data_eew) begin
        if (field_reg != int'(index)) begin
          ok &= !overlap(field_reg, regs_of(data_emul), int'(index), regs_of(index_emul));
        end
      end else if (index_eew < data_eew) begin
        if (index_emul < 0) begin
          ok &= !overlap(field_reg, regs_of(data_emul), int'(index), regs_of(index_emul));
        end else begin
          ok &= !overlap_widen(field_reg, regs_of(data_emul), int'(index), regs_of(index_emul));
        end
      end
      if (fields >= 2) begin
        ok &= !overlap(field_reg, regs_of(data_emul), int'(index), regs_of(index_emul));
      end
    end
    return ok;
  endfunction

  // Shape checks
  logic shape_ok;
  logic index_ok;

  always_comb begin
    index_ok = 1'b1;
    for (int field = 0; field < 8; field++) begin
      index_ok &= index_field_ok(field, vd, vs2, lmul, emul_mem, mem_eew, sew, mem_fields);
    end
  end

  always_comb begin
    shape_ok = 1'b1;
    unique case (fmt)
      FMT_SSS: begin
        shape_ok = vm_ok;
        if (lmul > 0) begin
          shape_ok &= aligned(vd, lmul) && (!vs2_vec || aligned(vs2, lmul)) &&
              (!vs1_vec || aligned(vs1, lmul));
        end
      end
      FMT_MSS: begin
        if (vd != vs2) shape_ok &= !overlap(int'(vd), 1, int'(vs2), regs_of(lmul));
        shape_ok &= aligned(vs2, lmul);
        if (vs1_vec) begin
          if (vd != vs1) shape_ok &= !overlap(int'(vd), 1, int'(vs1), regs_of(lmul));
          shape_ok &= aligned(vs1, lmul);
        end
      end
      FMT_DSS, FMT_DDS: begin
        shape_ok = (lmul <= 2) && (sew <= 2) && aligned(vd, lmul + 1) && vm_ok;
        if (fmt == FMT_DSS) begin
          shape_ok &= aligned(vs2, lmul);
          if (lmul < 0) begin
            shape_ok &= !overlap(int'(vd), regs_of(lmul + 1), int'(vs2), regs_of(lmul));
          end else begin
            shape_ok &= !overlap_widen(int'(vd), regs_of(lmul + 1), int'(vs2), regs_of(lmul));
          end
        end else begin
          shape_ok &= aligned(vs2, lmul + 1);
        end
        if (vs1_vec) begin
          shape_ok &= aligned(vs1, lmul);
          if (lmul < 0) begin
            shape_ok &= !overlap(int'(vd), regs_of(lmul + 1), int'(vs1), regs_of(lmul));
          end else begin
            shape_ok &= !overlap_widen(int'(vd), regs_of(lmul + 1), int'(vs1), regs_of(lmul));
          end
        end
      end
      FMT_SDS: begin
        shape_ok = (lmul <= 2) && (sew <= 2) && aligned(vs2, lmul + 1) && aligned(vd, lmul) &&
            vm_ok;
        if (vd != vs2) shape_ok &= !overlap(int'(vd), regs_of(lmul), int'(vs2), regs_of(lmul + 1));
        if (vs1_vec) shape_ok &= aligned(vs1, lmul);
      end
      FMT_RED: begin
        shape_ok = ((d_rel == 0) || (sew <= 2)) && aligned(vs2, lmul);
      end
      FMT_SLIDE: begin
        shape_ok = aligned(vs2, lmul) && aligned(vd, lmul) && vm_ok && (!slide_over || vd != vs2);
      end
      FMT_GATHER: begin
        shape_ok = aligned(vd, lmul) && aligned(vs2, lmul) && (vd != vs2) && vm_ok;
        if (vs1_vec) shape_ok &= aligned(vs1, lmul) && (vd != vs1);
      end
      FMT_GATHER16: begin
        shape_ok = emul_ok(1 - sew + lmul) && aligned(vd, lmul) && aligned(vs2, lmul) &&
            aligned(vs1, 1 - sew + lmul) && !overlap(
            int'(vd), regs_of(lmul), int'(vs1), regs_of(1 - sew + lmul)) && (vd != vs2) && vm_ok;
      end
      FMT_EXT: begin
        shape_ok = (sew + b_rel >= 0) && (vd != vs2) && vm_ok && emul_ok(emul_b) &&
            aligned(vd, lmul) && aligned(vs2, emul_b);
        if (emul_b < 0) begin
          shape_ok &= !overlap(int'(vd), regs_of(lmul), int'(vs2), regs_of(emul_b));
        end else begin
          shape_ok &= !overlap_widen(int'(vd), regs_of(lmul), int'(vs2), regs_of(emul_b));
        end
      end
      FMT_MSET: shape_ok = vm_ok && (vd != vs2);
      FMT_IOTA: begin
        shape_ok = vm_ok && aligned(vd, lmul) && !overlap(int'(vd), regs_of(lmul), int'(vs2), 1);
      end
      FMT_ID: shape_ok = vm_ok && aligned(vd, lmul);
      FMT_COMPRESS: begin
        shape_ok = aligned(vd, lmul) && aligned(vs2, lmul) && (vd != vs2) &&
            !overlap(int'(vd), regs_of(lmul), int'(vs1), 1);
      end
      FMT_MVNR: begin
        shape_ok = aligned(vd, lmul_log2(lmul_of_regs(vs1[2:0]))) &&
            aligned(vs2, lmul_log2(lmul_of_regs(vs1[2:0])));
      end
      FMT_LDST: begin
        shape_ok = emul_ok(emul_mem) && aligned(vd, emul_mem) &&
            (mem_fields * regs_of(emul_mem) <= 8) &&
            (int'(vd) + mem_fields * regs_of(emul_mem) <= 32) && (!is_load || vm_ok);
      end
      FMT_LDST_INDEX: begin
        shape_ok = emul_ok(emul_mem) && aligned(vd, lmul) && aligned(vs2, emul_mem) &&
            (mem_fields * regs_of(lmul) <= 8) && (int'(vd) + mem_fields * regs_of(lmul) <= 32) &&
            (!is_load || (index_ok && vm_ok));
      end
      FMT_WHOLE: shape_ok = aligned(vd, lmul_log2(lmul_of_regs(nf)));
      default: shape_ok = 1'b1;
    endcase
  end

  // vtype, vstart and frm requirements
  logic needs_vtype, needs_vstart_zero, sew_ok, frm_ok, vector_legal;

  assign needs_vtype = !(fmt == FMT_WHOLE && is_mem);
  assign needs_vstart_zero = !is_mem;
  assign sew_ok = sew_set[csr_i.vtype.sew];
  assign frm_ok = !is_fp || (req_i.frm < 3'd5);
  assign vector_legal = known && (!needs_vtype || !vill) &&
      (!needs_vstart_zero || csr_i.vstart == '0) && sew_ok && frm_ok && shape_ok;

  // vset* at decode
  logic is_vsetivli, is_vsetvl;
  logic [XLEN-1:0] new_type;
  logic [XLEN-1:0] avl;
  logic type_ill;
  int new_lmul, new_sew;
  logic [VL_W-1:0] old_vlmax, new_vlmax, new_vl;
  vtype_t new_vtype;

  assign is_vsetivli = (insn[31:30] == 2'b11);
  assign is_vsetvl   = insn[31];

  always_comb begin
    if (is_vsetivli) begin
      new_type = XLEN'(insn[29:20]);
      avl = XLEN'(vs1);
    end else if (is_vsetvl) begin
      new_type = req_i.rs2;
      avl = req_i.rs1;
    end else begin
      new_type = XLEN'(insn[30:20]);
      avl = req_i.rs1;
    end

    new_lmul = lmul_log2(vlmul_e'(new_type[2:0]));
    new_sew = int'(new_type[5:3]);
    new_vlmax = VL_W'(1) << (6 - new_sew + new_lmul);
    old_vlmax = vill ? '0 : (VL_W'(1) << (6 - sew + lmul));

    // Spike sets vill when SEW > LMUL * ELEN and when vsetvli x0,x0 would
    // change VLMAX.
    type_ill = (new_type[XLEN-1:8] != '0) || (new_lmul > 3) || (new_sew > 3) ||
        (new_sew > 3 + new_lmul) ||
        (!is_vsetivli && vd == '0 && vs1 == '0 && new_vlmax != old_vlmax);

    new_vtype = '{
        vill: 1'b0,
        vma: new_type[7],
        vta: new_type[6],
        sew_rsvd: 1'b0,
        sew: vsew_e'(new_type[4:3]),
        lmul: vlmul_e'(new_type[2:0])
    };
    if (type_ill) begin
      new_vtype = CSR_RESET.vtype;
      new_vl = '0;
    end else if (is_vsetivli || vs1 != '0) begin
      new_vl = (avl >= XLEN'(new_vlmax)) ? new_vlmax : VL_W'(avl);
    end else if (vd != '0) begin
      new_vl = new_vlmax;
    end else begin
      new_vl = csr_i.vl;
    end
  end

  // Zicsr on the vector CSRs
  logic [XLEN-1:0] csr_old, csr_source;
  logic [VSTART_W-1:0] csr_new;
  logic csr_write, csr_legal;

  always_comb begin
    unique case (csr_addr)
      CSR_VSTART: csr_old = XLEN'(csr_i.vstart);
      CSR_VXSAT: csr_old = XLEN'(vxsat_i);
      CSR_VXRM: csr_old = XLEN'(csr_i.vxrm);
      CSR_VCSR: csr_old = XLEN'({csr_i.vxrm, vxsat_i});
      CSR_VL: csr_old = XLEN'(csr_i.vl);
      CSR_VTYPE: csr_old = vtype_value(csr_i.vtype);
      default: csr_old = XLEN'(VLENB);
    endcase

    csr_source = funct3[2] ? XLEN'(vs1) : req_i.rs1;
    csr_write  = (funct3[1:0] == 2'b01) || (vs1 != '0);
    unique case (funct3[1:0])
      2'b01:   csr_new = VSTART_W'(csr_source);
      2'b10:   csr_new = VSTART_W'(csr_old | csr_source);
      default: csr_new = VSTART_W'(csr_old & ~csr_source);
    endcase

    // Read-only CSRs by address
    csr_legal = !(csr_write && csr_addr[11:10] == 2'b11);
  end

  assign waits_retire_o = valid_i && opcode == OpcSystem &&
      (csr_addr == CSR_VXSAT || csr_addr == CSR_VCSR);

  // Result
  reg_range_t [NUM_READ_RANGES-1:0] read_ranges;
  reg_range_t write_range;
  logic legal;
  logic [XLEN-1:0] scalar;

  always_comb begin
    unique case (scal)
      SCAL_X, SCAL_F: scalar = req_i.rs1;
      SCAL_SIMM: scalar = {{(XLEN - 5) {vs1[4]}}, vs1};
      SCAL_UIMM: scalar = XLEN'(vs1);
      default: scalar = '0;
    endcase
  end

  always_comb begin
    dec_o = '0;
    dec_o.tag = req_i.tag;
    dec_o.insn = insn;
    dec_o.mem_opcode = (opcode == OpcLoadFp) || (opcode == OpcStoreFp);
    dec_o.reads = read_ranges;
    dec_o.writes = write_range;
    dec_o.csr_after = csr_i;

    if (kind == KIND_LOCAL) begin
      legal = known && (opcode == OpcOpV || csr_legal);
      dec_o.kind = KIND_LOCAL;
      if (opcode == OpcOpV) begin
        dec_o.result = XLEN'(new_vl);
        dec_o.csr_after.vtype = new_vtype;
        dec_o.csr_after.vl = new_vl;
        dec_o.csr_after.vstart = '0;
      end else begin
        dec_o.result = csr_old;
        if (csr_write) begin
          unique case (csr_addr)
            CSR_VSTART: dec_o.csr_after.vstart = csr_new;
            CSR_VXSAT: begin
              dec_o.vxsat_we = 1'b1;
              dec_o.vxsat_value = csr_new[0];
            end
            CSR_VXRM: dec_o.csr_after.vxrm = vxrm_e'(csr_new[1:0]);
            CSR_VCSR: begin
              dec_o.csr_after.vxrm = vxrm_e'(csr_new[2:1]);
              dec_o.vxsat_we = 1'b1;
              dec_o.vxsat_value = csr_new[0];
            end
            default: ;
          endcase
        end
      end
    end else begin
      legal = vector_legal;
      dec_o.kind = KIND_VECTOR;
      dec_o.ff = is_ff;
      dec_o.fp_scalar = (scal == SCAL_F);
      dec_o.csr_after.vstart = '0;
    end

    if (!legal) begin
      dec_o.kind = KIND_TRAP;
      dec_o.reads = '0;
      dec_o.writes = '0;
      dec_o.ff = 1'b0;
      dec_o.result = '0;
      dec_o.csr_after = csr_i;
      dec_o.vxsat_we = 1'b0;
    end

    // Micro-op
    dec_o.uop.unit = unit;
    dec_o.uop.op = op;
    dec_o.uop.sew = csr_i.vtype.sew;
    dec_o.uop.lmul = csr_i.vtype.lmul;
    dec_o.uop.eew_d = sew_add(csr_i.vtype.sew, d_rel);
    dec_o.uop.eew_a = sew_add(csr_i.vtype.sew, a_rel);
    dec_o.uop.eew_b = sew_add(csr_i.vtype.sew, b_rel);
    dec_o.uop.mask_dst = mask_dst;
    dec_o.uop.vl = csr_i.vl;
    dec_o.uop.vstart = csr_i.vstart;
    dec_o.uop.vm = vm;
    dec_o.uop.vta = csr_i.vtype.vta;
    dec_o.uop.vma = csr_i.vtype.vma;
    dec_o.uop.src_a = vs1_vec ? SRC_VEC : ((scal == SCAL_NONE) ? SRC_NONE : SRC_SCALAR);
    dec_o.uop.vd = vd;
    dec_o.uop.vs1 = vs1;
    dec_o.uop.vs2 = vs2;
    dec_o.uop.scalar = scalar;
    dec_o.uop.rs2 = req_i.rs2;
    dec_o.uop.frm = (req_i.frm < 3'd5) ? frm_e'(req_i.frm) : FRM_RNE;
    dec_o.uop.vxrm = csr_i.vxrm;

    if (is_mem) begin
      dec_o.uop.mem = '{mop: mop, umop: umop, nf: nf, eew: vsew_e'(mem_eew)};
      if (fmt == FMT_LDST_INDEX) begin
        dec_o.uop.eew_d = csr_i.vtype.sew;
        dec_o.uop.eew_b = vsew_e'(mem_eew);
      end else begin
        dec_o.uop.eew_d = vsew_e'(mem_eew);
      end
      dec_o.uop.eew_a = SEW_64;
    end

    // Effective vl of special forms
    if (fmt == FMT_WHOLE) begin
      dec_o.uop.sew  = vsew_e'(mem_eew);
      dec_o.uop.lmul = lmul_of_regs(nf);
      dec_o.uop.vl   = VL_W'((whole_regs * int'(VLENB)) >> mem_eew);
    end else if (umop == UMOP_MASK && is_mem) begin
      dec_o.uop.vl = VL_W'((int'(csr_i.vl) + 7) >> 3);
    end else if (fmt == FMT_MVNR) begin
      dec_o.uop.lmul = lmul_of_regs(vs1[2:0]);
      dec_o.uop.vl   = VL_W'(((int'(vs1[2:0]) + 1) * int'(VLENB)) >> sew);
    end
  end

  // Register ranges
  logic mask_half;
  assign mask_half = !(csr_i.vtype.sew == SEW_8 && csr_i.vtype.lmul == LMUL_8);

  function automatic reg_range_t mask_range(input logic [VREG_W-1:0] base, input logic half);
    reg_range_t range;
    range.valid = 1'b1;
    range.base  = base;
    range.count = RANGE_COUNT_W'(1);
    range.half  = half;
    return range;
  endfunction

  function automatic reg_range_t element_range(input logic [VREG_W-1:0] base);
    return mask_range(base, 1'b1);
  endfunction

  localparam int unsigned ReadVs1 = 0;
  localparam int unsigned ReadVs2 = 1;
  localparam int unsigned ReadVd = 2;
  localparam int unsigned ReadMask = 3;

  always_comb begin
    read_ranges = '0;
    write_range = '0;
    if (!vm) read_ranges[ReadMask] = mask_range(5'd0, mask_half);

    unique case (fmt)
      FMT_SSS, FMT_DSS, FMT_DDS, FMT_SDS, FMT_SLIDE, FMT_GATHER, FMT_EXT: begin
        write_range = make_range(vd, emul_d, 1);
        if (vs2_vec) read_ranges[ReadVs2] = make_range(vs2, emul_b, 1);
        if (vs1_vec) read_ranges[ReadVs1] = make_range(vs1, emul_a, 1);
        if (reads_vd) read_ranges[ReadVd] = make_range(vd, emul_d, 1);
      end
      FMT_GATHER16: begin
        write_range = make_range(vd, lmul, 1);
        read_ranges[ReadVs2] = make_range(vs2, lmul, 1);
        read_ranges[ReadVs1] = make_range(vs1, 1 - sew + lmul, 1);
      end
      FMT_MSS: begin
        write_range = mask_range(vd, mask_half);
        read_ranges[ReadVs2] = make_range(vs2, lmul, 1);
        if (vs1_vec) read_ranges[ReadVs1] = make_range(vs1, lmul, 1);
      end
      FMT_RED: begin
        write_range = element_range(vd);
        read_ranges[ReadVs2] = make_range(vs2, lmul, 1);
        read_ranges[ReadVs1] = element_range(vs1);
      end
      FMT_MASKOP: begin
        write_range = mask_range(vd, mask_half);
        read_ranges[ReadVs2] = mask_range(vs2, mask_half);
        read_ranges[ReadVs1] = mask_range(vs1, mask_half);
      end
      FMT_MSET: begin
        write_range = mask_range(vd, mask_half);
        read_ranges[ReadVs2] = mask_range(vs2, mask_half);
      end
      FMT_IOTA: begin
        write_range = make_range(vd, lmul, 1);
        read_ranges[ReadVs2] = mask_range(vs2, mask_half);
      end
      FMT_ID:   write_range = make_range(vd, lmul, 1);
      FMT_CPOP: read_ranges[ReadVs2] = mask_range(vs2, mask_half);
      FMT_COMPRESS: begin
        write_range = make_range(vd, lmul, 1);
        read_ranges[ReadVs2] = make_range(vs2, lmul, 1);
        read_ranges[ReadVs1] = mask_range(vs1, mask_half);
      end
      FMT_MVXS: read_ranges[ReadVs2] = element_range(vs2);
      FMT_MVSX: write_range = element_range(vd);
      FMT_MVNR: begin
        write_range = make_range(vd, lmul_log2(lmul_of_regs(vs1[2:0])), 1);
        read_ranges[ReadVs2] = make_range(vs2, lmul_log2(lmul_of_regs(vs1[2:0])), 1);
      end
      FMT_LDST, FMT_LDST_INDEX, FMT_WHOLE: begin
        if (fmt == FMT_WHOLE) begin
          if (is_load) write_range = make_range(vd, lmul_log2(lmul_of_regs(nf)), 1);
          else read_ranges[ReadVd] = make_range(vd, lmul_log2(lmul_of_regs(nf)), 1);
        end else begin
          if (is_load)
            write_range = make_range(vd, (fmt == FMT_LDST) ? emul_mem : lmul, mem_fields);
          else
            read_ranges[ReadVd] = make_range(vd, (fmt == FMT_LDST) ? emul_mem : lmul, mem_fields);
        end
        if (fmt == FMT_LDST_INDEX) read_ranges[ReadVs2] = make_range(vs2, emul_mem, 1);
      end
      default:  ;
    endcase

    if (kind != KIND_VECTOR) begin
      read_ranges = '0;
      write_range = '0;
    end
  end

  `MVU_ASSERT_KNOWN(DecodeKindKnown, valid_i ? dec_o.kind : KIND_VECTOR, clk_i, rst_ni)
  `MVU_ASSERT(TrapCarriesNoCsrWrite, valid_i && dec_o.kind == KIND_TRAP |-> !dec_o.vxsat_we, clk_i,
              rst_ni)
  `MVU_ASSERT(VectorClearsVstart,
              valid_i && dec_o.kind == KIND_VECTOR |-> dec_o.csr_after.vstart == '0, clk_i, rst_ni)

endmodule
