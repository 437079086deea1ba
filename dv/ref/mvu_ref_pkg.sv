// Instruction-level reference model of the Matera-VPU architectural state
package mvu_ref_pkg;
  import mvu_pkg::*;

  // Predicted response of one instruction
  typedef struct {
    bit                trap;
    cause_e            cause;
    bit [63:0]         tval;
    bit [VSTART_W-1:0] vstart;
    bit [4:0]          fflags;
    bit                vxsat;
    bit [VL_W-1:0]     vl;
    bit [63:0]         scalar;
  } ref_resp_t;

  typedef struct {
    bit [PPN_W-1:0] ppn;
    bit             huge;
    tlb_status_e    status;
  } ref_page_t;

  typedef enum int {
    KIND_ILLEGAL,
    KIND_VSET,
    KIND_CSR,
    KIND_LOAD,
    KIND_STORE,
    KIND_ARITH
  } ref_kind_e;

  // Operand shapes, one per group of legality rules
  typedef enum int {
    FORM_SSS,
    FORM_MERGE,
    FORM_CARRY,
    FORM_MSS,
    FORM_DSS,
    FORM_DDS,
    FORM_SDS,
    FORM_EXT,
    FORM_RED,
    FORM_WRED,
    FORM_MASK_LOGIC,
    FORM_SLIDE_UP,
    FORM_SLIDE_DOWN,
    FORM_GATHER,
    FORM_GATHER16,
    FORM_COMPRESS,
    FORM_MVNR,
    FORM_MV_X_S,
    FORM_MV_S_X,
    FORM_MASK_SCALAR,
    FORM_MASK_SET,
    FORM_IOTA,
    FORM_VID
  } ref_form_e;

  typedef enum int {
    OPND_VEC,
    OPND_XREG,
    OPND_SIMM,
    OPND_UIMM,
    OPND_FREG,
    OPND_NONE
  } ref_opnd_e;

  // Decoded instruction
  typedef struct {
    ref_kind_e     kind;
    ref_form_e     form;
    unit_e         unit;
    bit [OP_W-1:0] op;
    ref_opnd_e     opnd;
    bit            use_vs1;
    bit            fp;
    bit [3:0]      fp_sews;
    bit            fixed;
    int            ext_div;
    bit [2:0]      funct3;
    bit [5:0]      funct6;
    bit            vm;
    int            vd;
    int            vs1;
    int            vs2;
    mop_e          mop;
    umop_e         umop;
    bit [2:0]      nf;
    int            eew;
    bit [11:0]     csr;
  } ref_insn_t;

  localparam bit [2:0] OPIVV = 3'd0;
  localparam bit [2:0] OPFVV = 3'd1;
  localparam bit [2:0] OPMVV = 3'd2;
  localparam bit [2:0] OPIVI = 3'd3;
  localparam bit [2:0] OPIVX = 3'd4;
  localparam bit [2:0] OPFVF = 3'd5;
  localparam bit [2:0] OPMVX = 3'd6;
  localparam bit [2:0] OPCFG = 3'd7;

  localparam bit [6:0] OPCODE_OPV = 7'h57;
  localparam bit [6:0] OPCODE_LOAD_FP = 7'h07;
  localparam bit [6:0] OPCODE_STORE_FP = 7'h27;
  localparam bit [6:0] OPCODE_SYSTEM = 7'h73;

  // FP SEW sets, bit k allows SEW 8 << k
  localparam bit [3:0] FP_SEWS = 4'b1110;
  localparam bit [3:0] FP_WIDE_SEWS = 4'b0110;
  localparam bit [3:0] FP_NARROW_INT_SEWS = 4'b0111;

  localparam bit [63:0] VTYPE_VILL = 64'h8000_0000_0000_0000;

  function automatic bit [63:0] width_mask(int width);
    return ~(~64'd0 << width);
  endfunction

  function automatic bit [63:0] sext(bit [63:0] value, int width);
    if (width >= 64) return value;
    return value[width-1] ? (value | (~64'd0 << width)) : (value & width_mask(width));
  endfunction

  // Scalar FP operand of a .vf instruction. A value narrower than 64 bits
  // must be NaN-boxed, otherwise it reads as the canonical NaN.
  function automatic bit [63:0] fp_scalar(bit [63:0] value, int sew);
    if (sew >= 64) return value;
    if ((value >> sew) == (~64'd0 >> sew)) return value & ~(~64'd0 << sew);
    return mvu_ref_fp_pkg::canonical_nan(sew);
  endfunction

  // Register group overlap and alignment, sizes in registers. A fractional
  // group counts as one register for overlap and is always aligned.
  function automatic bit aligned(int vector_reg, real size);
    int count = int'($floor(size));
    if (count < 1) return 1;
    return (vector_reg % count) == 0;
  endfunction

  function automatic bit overlapped(int a_start, real a_size, int b_start, real b_size);
    int a_count = int'($floor(a_size));
    int b_count = int'($floor(b_size));
    int a_end;
    int b_end;
    if (a_count == 0) a_count = 1;
    if (b_count == 0) b_count = 1;
    a_end = a_start + a_count;
    b_end = b_start + b_count;
    return ((a_end > b_end ? a_end : b_end) - (a_start < b_start ? a_start : b_start))
        < (a_count + b_count);
  endfunction

  // A widening destination may overlap its narrow source only in its highest part
  function automatic bit overlapped_widen(int a_start, real a_size, int b_start, real b_size);
    int b_count = int'($floor(b_size));
    if (b_count == 0) b_count = 1;
    if (a_start < b_start && overlapped(
            a_start, a_size, b_start, b_size
        ) && !overlapped(
            a_start, a_size, b_start + b_count, b_size
        ))
      return 0;
    return overlapped(a_start, a_size, b_start, b_size);
  endfunction

  class mvu_ref;
    bit [VLEN-1:0] vreg[32];
    bit [63:0] vtype;
    bit [VL_W-1:0] vl;
    bit [VSTART_W-1:0] vstart;
    bit [1:0] vxrm;
    bit vxsat;

    ref_page_t pages[bit [VPN_W-1:0]];
    byte unsigned mem[bit [PADDR_W-1:0]];

    function new();
      foreach (vreg[r]) vreg[r] = '0;
      reset();
    endfunction

    // The register file and memory keep their contents, as in the block
    function void reset();
      vtype = VTYPE_VILL;
      vl = '0;
      vstart = '0;
      vxrm = '0;
      vxsat = 1'b0;
    endfunction

    // ------------------------------------------------------------------
    // Memory and translation

    function void map_page(bit [63:0] vaddr, bit [PADDR_W-1:0] paddr, bit huge,
                           tlb_status_e status);
      ref_page_t page;
      bit [VPN_W-1:0] vpn = vaddr[63:PAGE_OFFSET_W];
      page.huge   = huge;
      page.status = status;
      if (!huge) begin
        page.ppn   = paddr[PADDR_W-1:PAGE_OFFSET_W];
        pages[vpn] = page;
      end else begin
        page.ppn = {paddr[PADDR_W-1:HUGE_OFFSET_W], 9'd0};
        vpn[8:0] = '0;
        for (int k = 0; k < 512; k++) pages[vpn+VPN_W'(k)] = page;
      end
    endfunction

    // Unmapped pages answer with a page fault
    function bit translate(bit [63:0] vaddr, bit store, output bit [PADDR_W-1:0] paddr,
                           output tlb_status_e status);
      bit [VPN_W-1:0] vpn = vaddr[63:PAGE_OFFSET_W];
      ref_page_t page;
      paddr = '0;
      if (!pages.exists(vpn)) begin
        status = TLB_PAGE_FAULT;
        return 1'b0;
      end
      page   = pages[vpn];
      status = page.status;
      if (page.huge) paddr = {page.ppn[PPN_W-1:9], vaddr[HUGE_OFFSET_W-1:0]};
      else paddr = {page.ppn, vaddr[PAGE_OFFSET_W-1:0]};
      return status == TLB_OK;
    endfunction

    function byte unsigned read_byte(bit [PADDR_W-1:0] paddr);
      return mem.exists(paddr) ? mem[paddr] : 8'd0;
    endfunction

    // ------------------------------------------------------------------
    // Register access

    function int cur_sew();
      return 8 << vtype[5:3];
    endfunction

    function real cur_lmul();
      case (vtype[2:0])
        3'd0: return 1.0;
        3'd1: return 2.0;
        3'd2: return 4.0;
        3'd3: return 8.0;
        3'd5: return 0.125;
        3'd6: return 0.25;
        3'd7: return 0.5;
        default: return 0.0;
      endcase
    endfunction

    function bit vill();
      return vtype[63];
    endfunction

    function int vlmax_of(bit [63:0] type_value);
      int sew = 8 << type_value[5:3];
      case (type_value[2:0])
        3'd0: return VLEN / sew;
        3'd1: return 2 * VLEN / sew;
        3'd2: return 4 * VLEN / sew;
        3'd3: return 8 * VLEN / sew;
        3'd5: return VLEN / sew / 8;
        3'd6: return VLEN / sew / 4;
        3'd7: return VLEN / sew / 2;
        default: return 0;
      endcase
    endfunction

    // Element index of a register group at width bits, little-endian bytes
    function bit [63:0] read_elem(int base, int index, int width);
      int bytes = width / 8;
      bit [63:0] value = '0;
      for (int k = 0; k < bytes; k++) begin
        int position = index * bytes + k;
        value[8*k+:8] = vreg[(base+position/VLENB)%NUM_VREGS][8*(position%VLENB)+:8];
      end
      return value;
    endfunction

    function void write_elem(int base, int index, int width, bit [63:0] value);
      int bytes = width / 8;
      for (int k = 0; k < bytes; k++) begin
        int position = index * bytes + k;
        vreg[(base+position/VLENB)%NUM_VREGS][8*(position%VLENB)+:8] = value[8*k+:8];
      end
    endfunction

    function bit mask_bit(int vector_reg, int index);
      return vreg[vector_reg][index];
    endfunction

    function void write_mask_bit(int vector_reg, int index, bit value);
      vreg[vector_reg][index] = value;
    endfunction

    function bit active(ref_insn_t d, int index);
      return d.vm || vreg[0][index];
    endfunction

    // ------------------------------------------------------------------
    // Decode

    function void arith(inout ref_insn_t d, input unit_e unit, input bit [OP_W-1:0] op,
                        input ref_form_e form, input string forms);
      byte category;
      case (d.funct3)
        OPIVV, OPMVV, OPFVV: category = "V";
        OPIVX, OPMVX: category = "X";
        OPIVI: category = "I";
        default: category = "F";
      endcase
      for (int k = 0; k < forms.len(); k++) begin
        if (forms.getc(k) == category) begin
          d.kind = KIND_ARITH;
          d.unit = unit;
          d.op   = op;
          d.form = form;
          return;
        end
      end
    endfunction

    function void fp_arith(inout ref_insn_t d, input unit_e unit, input bit [OP_W-1:0] op,
                           input ref_form_e form, input string forms, input bit [3:0] sews);
      arith(d, unit, op, form, forms);
      d.fp = 1'b1;
      d.fp_sews = sews;
    endfunction

    function ref_insn_t decode(bit [31:0] insn);
      ref_insn_t d;
      d.kind = KIND_ILLEGAL;
      d.form = FORM_SSS;
      d.unit = UNIT_NONE;
      d.op = '0;
      d.opnd = OPND_NONE;
      d.use_vs1 = 1'b0;
      d.fp = 1'b0;
      d.fp_sews = '0;
      d.fixed = 1'b0;
      d.ext_div = 1;
      d.funct3 = insn[14:12];
      d.funct6 = insn[31:26];
      d.vm = insn[25];
      d.vd = int'(insn[11:7]);
      d.vs1 = int'(insn[19:15]);
      d.vs2 = int'(insn[24:20]);
      d.mop = mop_e'(insn[27:26]);
      d.umop = UMOP_NORMAL;
      d.nf = insn[31:29];
      d.eew = 8;
      d.csr = insn[31:20];

      case (insn[6:0])
        OPCODE_OPV: begin
          if (d.funct3 == OPCFG) decode_vset(insn, d);
          else decode_opv(d);
        end
        OPCODE_LOAD_FP, OPCODE_STORE_FP: decode_mem(insn, d);
        OPCODE_SYSTEM: begin
          if (d.funct3 != 3'd0 && d.funct3 != 3'd4) begin
            case (d.csr)
              CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR, CSR_VL, CSR_VTYPE, CSR_VLENB:
              d.kind = KIND_CSR;
              default: ;
            endcase
          end
        end
        default: ;
      endcase
      return d;
    endfunction

    function void decode_vset(bit [31:0] insn, inout ref_insn_t d);
      if (insn[31] == 1'b0 || insn[31:30] == 2'b11 || insn[31:25] == 7'b100_0000)
        d.kind = KIND_VSET;
    endfunction

    function void decode_mem(bit [31:0] insn, inout ref_insn_t d);
      bit store = insn[6:0] == OPCODE_STORE_FP;
      bit [4:0] lumop = insn[24:20];
      case (d.funct3)
        3'd0: d.eew = 8;
        3'd5: d.eew = 16;
        3'd6: d.eew = 32;
        3'd7: d.eew = 64;
        default: return;
      endcase
      if (insn[28]) return;
      d.unit = UNIT_LSU;
      d.op   = store ? LSU_STORE : LSU_LOAD;
      if (d.mop == MOP_UNIT) begin
        case (lumop)
          5'b00000: d.umop = UMOP_NORMAL;
          5'b01000: begin
            if (!d.vm || !(d.nf inside {3'd0, 3'd1, 3'd3, 3'd7})) return;
            if (store && d.funct3 != 3'd0) return;
            d.umop = UMOP_WHOLE;
          end
          5'b01011: begin
            if (!d.vm || d.nf != 3'd0 || d.funct3 != 3'd0) return;
            d.umop = UMOP_MASK;
          end
          5'b10000: begin
            if (store) return;
            d.umop = UMOP_FF;
          end
          default:  return;
        endcase
      end
      d.kind = store ? KIND_STORE : KIND_LOAD;
    endfunction

    function void decode_opv(inout ref_insn_t d);
      case (d.funct3)
        OPIVV, OPMVV, OPFVV: begin
          d.opnd = OPND_VEC;
          d.use_vs1 = 1'b1;
        end
        OPIVX, OPMVX: d.opnd = OPND_XREG;
        OPIVI: d.opnd = OPND_SIMM;
        default: d.opnd = OPND_FREG;
      endcase
      case (d.funct3)
        OPIVV, OPIVX, OPIVI: decode_opi(d);
        OPMVV, OPMVX: decode_opm(d);
        default: decode_opf(d);
      endcase
    endfunction

    function void decode_opi(inout ref_insn_t d);
      if (d.funct3 == OPIVI && (d.funct6 inside {6'b001100, 6'b001110, 6'b001111, 6'b100101}
                                || d.funct6[5:3] == 3'b101))
        d.opnd = OPND_UIMM;
      case (d.funct6)
        6'b000000: arith(d, UNIT_IALU, IALU_ADD, FORM_SSS, "VXI");
        6'b000010: arith(d, UNIT_IALU, IALU_SUB, FORM_SSS, "VX");
        6'b000011: arith(d, UNIT_IALU, IALU_RSUB, FORM_SSS, "XI");
        6'b000100: arith(d, UNIT_IALU, IALU_MINU, FORM_SSS, "VX");
        6'b000101: arith(d, UNIT_IALU, IALU_MIN, FORM_SSS, "VX");
        6'b000110: arith(d, UNIT_IALU, IALU_MAXU, FORM_SSS, "VX");
        6'b000111: arith(d, UNIT_IALU, IALU_MAX, FORM_SSS, "VX");
        6'b001001: arith(d, UNIT_IALU, IALU_AND, FORM_SSS, "VXI");
        6'b001010: arith(d, UNIT_IALU, IALU_OR, FORM_SSS, "VXI");
        6'b001011: arith(d, UNIT_IALU, IALU_XOR, FORM_SSS, "VXI");
        6'b001100: arith(d, UNIT_PERM, PERM_RGATHER, FORM_GATHER, "VXI");
        6'b001110: begin
          if (d.funct3 == OPIVV) arith(d, UNIT_PERM, PERM_RGATHEREI16, FORM_GATHER16, "V");
          else arith(d, UNIT_PERM, PERM_SLIDEUP, FORM_SLIDE_UP, "XI");
        end
        6'b001111: arith(d, UNIT_PERM, PERM_SLIDEDOWN, FORM_SLIDE_DOWN, "XI");
        6'b010000: if (!d.vm) arith(d, UNIT_IALU, IALU_ADC, FORM_CARRY, "VXI");
        6'b010001: arith(d, UNIT_IALU, IALU_MADC, FORM_MSS, "VXI");
        6'b010010: if (!d.vm) arith(d, UNIT_IALU, IALU_SBC, FORM_CARRY, "VX");
        6'b010011: arith(d, UNIT_IALU, IALU_MSBC, FORM_MSS, "VX");
        6'b010111: begin
          if (!d.vm) arith(d, UNIT_IALU, IALU_MERGE, FORM_MERGE, "VXI");
          else if (d.vs2 == 0) arith(d, UNIT_IALU, IALU_MV, FORM_MERGE, "VXI");
        end
        6'b011000: arith(d, UNIT_IALU, IALU_MSEQ, FORM_MSS, "VXI");
        6'b011001: arith(d, UNIT_IALU, IALU_MSNE, FORM_MSS, "VXI");
        6'b011010: arith(d, UNIT_IALU, IALU_MSLTU, FORM_MSS, "VX");
        6'b011011: arith(d, UNIT_IALU, IALU_MSLT, FORM_MSS, "VX");
        6'b011100: arith(d, UNIT_IALU, IALU_MSLEU, FORM_MSS, "VXI");
        6'b011101: arith(d, UNIT_IALU, IALU_MSLE, FORM_MSS, "VXI");
        6'b011110: arith(d, UNIT_IALU, IALU_MSGTU, FORM_MSS, "XI");
        6'b011111: arith(d, UNIT_IALU, IALU_MSGT, FORM_MSS, "XI");
        6'b100000: arith(d, UNIT_IALU, IALU_SADDU, FORM_SSS, "VXI");
        6'b100001: arith(d, UNIT_IALU, IALU_SADD, FORM_SSS, "VXI");
        6'b100010: arith(d, UNIT_IALU, IALU_SSUBU, FORM_SSS, "VX");
        6'b100011: arith(d, UNIT_IALU, IALU_SSUB, FORM_SSS, "VX");
        6'b100101: arith(d, UNIT_IALU, IALU_SLL, FORM_SSS, "VXI");
        6'b100111: begin
          if (d.funct3 != OPIVI) arith(d, UNIT_IMUL, IMUL_SMUL, FORM_SSS, "VX");
          else if (d.vm && d.vs1 inside {0, 1, 3, 7})
            arith(d, UNIT_IALU, IALU_MVNR, FORM_MVNR, "I");
        end
        6'b101000: arith(d, UNIT_IALU, IALU_SRL, FORM_SSS, "VXI");
        6'b101001: arith(d, UNIT_IALU, IALU_SRA, FORM_SSS, "VXI");
        6'b101010: arith(d, UNIT_IALU, IALU_SSRL, FORM_SSS, "VXI");
        6'b101011: arith(d, UNIT_IALU, IALU_SSRA, FORM_SSS, "VXI");
        6'b101100: arith(d, UNIT_IALU, IALU_NSRL, FORM_SDS, "VXI");
        6'b101101: arith(d, UNIT_IALU, IALU_NSRA, FORM_SDS, "VXI");
        6'b101110: arith(d, UNIT_IALU, IALU_NCLIPU, FORM_SDS, "VXI");
        6'b101111: arith(d, UNIT_IALU, IALU_NCLIP, FORM_SDS, "VXI");
        6'b110000: arith(d, UNIT_PERM, PERM_WREDSUMU, FORM_WRED, "V");
        6'b110001: arith(d, UNIT_PERM, PERM_WREDSUM, FORM_WRED, "V");
        default:   ;
      endcase
      d.fixed = d.kind == KIND_ARITH && (d.funct6 inside {[6'b100000 : 6'b100011]}
                                         || d.funct6 inside {6'b101010, 6'b101011, 6'b101110, 6'b101111}
                                         || (d.funct6 == 6'b100111 && d.funct3 != OPIVI));
    endfunction

    function void decode_opm(inout ref_insn_t d);
      bit vv = d.funct3 == OPMVV;
      case (d.funct6)
        6'b000000: arith(d, UNIT_PERM, PERM_REDSUM, FORM_RED, "V");
        6'b000001: arith(d, UNIT_PERM, PERM_REDAND, FORM_RED, "V");
        6'b000010: arith(d, UNIT_PERM, PERM_REDOR, FORM_RED, "V");
        6'b000011: arith(d, UNIT_PERM, PERM_REDXOR, FORM_RED, "V");
        6'b000100: arith(d, UNIT_PERM, PERM_REDMINU, FORM_RED, "V");
        6'b000101: arith(d, UNIT_PERM, PERM_REDMIN, FORM_RED, "V");
        6'b000110: arith(d, UNIT_PERM, PERM_REDMAXU, FORM_RED, "V");
        6'b000111: arith(d, UNIT_PERM, PERM_REDMAX, FORM_RED, "V");
        6'b001000: arith(d, UNIT_IALU, IALU_AADDU, FORM_SSS, "VX");
        6'b001001: arith(d, UNIT_IALU, IALU_AADD, FORM_SSS, "VX");
        6'b001010: arith(d, UNIT_IALU, IALU_ASUBU, FORM_SSS, "VX");
        6'b001011: arith(d, UNIT_IALU, IALU_ASUB, FORM_SSS, "VX");
        6'b001110: arith(d, UNIT_PERM, PERM_SLIDE1UP, FORM_SLIDE_UP, "X");
        6'b001111: arith(d, UNIT_PERM, PERM_SLIDE1DOWN, FORM_SLIDE_DOWN, "X");
        6'b010000: begin
          if (!vv) begin
            if (d.vm && d.vs2 == 0) arith(d, UNIT_PERM, PERM_MV_S_X, FORM_MV_S_X, "X");
          end else if (d.vs1 == 0) begin
            if (d.vm) arith(d, UNIT_PERM, PERM_MV_X_S, FORM_MV_X_S, "V");
          end else if (d.vs1 == 16) begin
            arith(d, UNIT_PERM, PERM_CPOP, FORM_MASK_SCALAR, "V");
          end else if (d.vs1 == 17) begin
            arith(d, UNIT_PERM, PERM_FIRST, FORM_MASK_SCALAR, "V");
          end
          d.use_vs1 = 1'b0;
        end
        6'b010010: begin
          case (d.vs1)
            2: arith(d, UNIT_IALU, IALU_ZEXT, FORM_EXT, "V");
            3: arith(d, UNIT_IALU, IALU_SEXT, FORM_EXT, "V");
            4: arith(d, UNIT_IALU, IALU_ZEXT, FORM_EXT, "V");
            5: arith(d, UNIT_IALU, IALU_SEXT, FORM_EXT, "V");
            6: arith(d, UNIT_IALU, IALU_ZEXT, FORM_EXT, "V");
            7: arith(d, UNIT_IALU, IALU_SEXT, FORM_EXT, "V");
            default: ;
          endcase
          d.ext_div = 16 >> (d.vs1 / 2);
          d.use_vs1 = 1'b0;
        end
        6'b010100: begin
          case (d.vs1)
            1: arith(d, UNIT_PERM, PERM_MSBF, FORM_MASK_SET, "V");
            2: arith(d, UNIT_PERM, PERM_MSOF, FORM_MASK_SET, "V");
            3: arith(d, UNIT_PERM, PERM_MSIF, FORM_MASK_SET, "V");
            16: arith(d, UNIT_PERM, PERM_IOTA, FORM_IOTA, "V");
            17: if (d.vs2 == 0) arith(d, UNIT_PERM, PERM_ID, FORM_VID, "V");
            default: ;
          endcase
          d.use_vs1 = 1'b0;
        end
        6'b010111: if (d.vm) arith(d, UNIT_PERM, PERM_COMPRESS, FORM_COMPRESS, "V");
        6'b011000: if (d.vm) arith(d, UNIT_PERM, PERM_MANDN, FORM_MASK_LOGIC, "V");
        6'b011001: if (d.vm) arith(d, UNIT_PERM, PERM_MAND, FORM_MASK_LOGIC, "V");
        6'b011010: if (d.vm) arith(d, UNIT_PERM, PERM_MOR, FORM_MASK_LOGIC, "V");
        6'b011011: if (d.vm) arith(d, UNIT_PERM, PERM_MXOR, FORM_MASK_LOGIC, "V");
        6'b011100: if (d.vm) arith(d, UNIT_PERM, PERM_MORN, FORM_MASK_LOGIC, "V");
        6'b011101: if (d.vm) arith(d, UNIT_PERM, PERM_MNAND, FORM_MASK_LOGIC, "V");
        6'b011110: if (d.vm) arith(d, UNIT_PERM, PERM_MNOR, FORM_MASK_LOGIC, "V");
        6'b011111: if (d.vm) arith(d, UNIT_PERM, PERM_MXNOR, FORM_MASK_LOGIC, "V");
        6'b100000: arith(d, UNIT_IMUL, IMUL_DIVU, FORM_SSS, "VX");
        6'b100001: arith(d, UNIT_IMUL, IMUL_DIV, FORM_SSS, "VX");
        6'b100010: arith(d, UNIT_IMUL, IMUL_REMU, FORM_SSS, "VX");
        6'b100011: arith(d, UNIT_IMUL, IMUL_REM, FORM_SSS, "VX");
        6'b100100: arith(d, UNIT_IMUL, IMUL_MULHU, FORM_SSS, "VX");
        6'b100101: arith(d, UNIT_IMUL, IMUL_MUL, FORM_SSS, "VX");
        6'b100110: arith(d, UNIT_IMUL, IMUL_MULHSU, FORM_SSS, "VX");
        6'b100111: arith(d, UNIT_IMUL, IMUL_MULH, FORM_SSS, "VX");
        6'b101001: arith(d, UNIT_IMUL, IMUL_MADD, FORM_SSS, "VX");
        6'b101011: arith(d, UNIT_IMUL, IMUL_NMSUB, FORM_SSS, "VX");
        6'b101101: arith(d, UNIT_IMUL, IMUL_MACC, FORM_SSS, "VX");
        6'b101111: arith(d, UNIT_IMUL, IMUL_NMSAC, FORM_SSS, "VX");
        6'b110000: arith(d, UNIT_IALU, IALU_WADDU, FORM_DSS, "VX");
        6'b110001: arith(d, UNIT_IALU, IALU_WADD, FORM_DSS, "VX");
        6'b110010: arith(d, UNIT_IALU, IALU_WSUBU, FORM_DSS, "VX");
        6'b110011: arith(d, UNIT_IALU, IALU_WSUB, FORM_DSS, "VX");
        6'b110100: arith(d, UNIT_IALU, IALU_WADDU, FORM_DDS, "VX");
        6'b110101: arith(d, UNIT_IALU, IALU_WADD, FORM_DDS, "VX");
        6'b110110: arith(d, UNIT_IALU, IALU_WSUBU, FORM_DDS, "VX");
        6'b110111: arith(d, UNIT_IALU, IALU_WSUB, FORM_DDS, "VX");
        6'b111000: arith(d, UNIT_IMUL, IMUL_WMULU, FORM_DSS, "VX");
        6'b111010: arith(d, UNIT_IMUL, IMUL_WMULSU, FORM_DSS, "VX");
        6'b111011: arith(d, UNIT_IMUL, IMUL_WMUL, FORM_DSS, "VX");
        6'b111100: arith(d, UNIT_IMUL, IMUL_WMACCU, FORM_DSS, "VX");
        6'b111101: arith(d, UNIT_IMUL, IMUL_WMACC, FORM_DSS, "VX");
        6'b111110: arith(d, UNIT_IMUL, IMUL_WMACCUS, FORM_DSS, "X");
        6'b111111: arith(d, UNIT_IMUL, IMUL_WMACCSU, FORM_DSS, "VX");
        default:   ;
      endcase
      d.fixed = d.kind == KIND_ARITH && d.funct6 inside {[6'b001000 : 6'b001011]};
    endfunction

    function void decode_opf(inout ref_insn_t d);
      case (d.funct6)
        6'b000000: fp_arith(d, UNIT_FMA, FMA_ADD, FORM_SSS, "VF", FP_SEWS);
        6'b000001: fp_arith(d, UNIT_PERM, PERM_FREDUSUM, FORM_RED, "V", FP_SEWS);
        6'b000010: fp_arith(d, UNIT_FMA, FMA_SUB, FORM_SSS, "VF", FP_SEWS);
        6'b000011: fp_arith(d, UNIT_PERM, PERM_FREDOSUM, FORM_RED, "V", FP_SEWS);
        6'b000100: fp_arith(d, UNIT_FDIV, FDIV_MIN, FORM_SSS, "VF", FP_SEWS);
        6'b000101: fp_arith(d, UNIT_PERM, PERM_FREDMIN, FORM_RED, "V", FP_SEWS);
        6'b000110: fp_arith(d, UNIT_FDIV, FDIV_MAX, FORM_SSS, "VF", FP_SEWS);
        6'b000111: fp_arith(d, UNIT_PERM, PERM_FREDMAX, FORM_RED, "V", FP_SEWS);
        6'b001000: fp_arith(d, UNIT_FDIV, FDIV_SGNJ, FORM_SSS, "VF", FP_SEWS);
        6'b001001: fp_arith(d, UNIT_FDIV, FDIV_SGNJN, FORM_SSS, "VF", FP_SEWS);
        6'b001010: fp_arith(d, UNIT_FDIV, FDIV_SGNJX, FORM_SSS, "VF", FP_SEWS);
        6'b001110: fp_arith(d, UNIT_PERM, PERM_FSLIDE1UP, FORM_SLIDE_UP, "F", FP_SEWS);
        6'b001111: fp_arith(d, UNIT_PERM, PERM_FSLIDE1DOWN, FORM_SLIDE_DOWN, "F", FP_SEWS);
        6'b010000: begin
          if (d.funct3 == OPFVF) begin
            if (d.vm && d.vs2 == 0) fp_arith(d, UNIT_PERM, PERM_FMV_S_F, FORM_MV_S_X, "F", FP_SEWS);
          end else if (d.vm && d.vs1 == 0) begin
            fp_arith(d, UNIT_PERM, PERM_FMV_F_S, FORM_MV_X_S, "V", FP_SEWS);
          end
          d.use_vs1 = 1'b0;
        end
        6'b010010: begin
          decode_fcvt(d);
          d.use_vs1 = 1'b0;
        end
        6'b010011: begin
          case (d.vs1)
            0: fp_arith(d, UNIT_FDIV, FDIV_SQRT, FORM_SSS, "V", FP_SEWS);
            4: fp_arith(d, UNIT_FDIV, FDIV_RSQRT7, FORM_SSS, "V", FP_SEWS);
            5: fp_arith(d, UNIT_FDIV, FDIV_REC7, FORM_SSS, "V", FP_SEWS);
            16: fp_arith(d, UNIT_FDIV, FDIV_CLASS, FORM_SSS, "V", FP_SEWS);
            default: ;
          endcase
          d.use_vs1 = 1'b0;
        end
        6'b010111: begin
          if (!d.vm) fp_arith(d, UNIT_IALU, IALU_MERGE, FORM_MERGE, "F", FP_SEWS);
          else if (d.vs2 == 0) fp_arith(d, UNIT_IALU, IALU_MV, FORM_MERGE, "F", FP_SEWS);
        end
        6'b011000: fp_arith(d, UNIT_FDIV, FDIV_MFEQ, FORM_MSS, "VF", FP_SEWS);
        6'b011001: fp_arith(d, UNIT_FDIV, FDIV_MFLE, FORM_MSS, "VF", FP_SEWS);
        6'b011011: fp_arith(d, UNIT_FDIV, FDIV_MFLT, FORM_MSS, "VF", FP_SEWS);
        6'b011100: fp_arith(d, UNIT_FDIV, FDIV_MFNE, FORM_MSS, "VF", FP_SEWS);
        6'b011101: fp_arith(d, UNIT_FDIV, FDIV_MFGT, FORM_MSS, "F", FP_SEWS);
        6'b011111: fp_arith(d, UNIT_FDIV, FDIV_MFGE, FORM_MSS, "F", FP_SEWS);
        6'b100000: fp_arith(d, UNIT_FDIV, FDIV_DIV, FORM_SSS, "VF", FP_SEWS);
        6'b100001: fp_arith(d, UNIT_FDIV, FDIV_RDIV, FORM_SSS, "F", FP_SEWS);
        6'b100100: fp_arith(d, UNIT_FMA, FMA_MUL, FORM_SSS, "VF", FP_SEWS);
        6'b100111: fp_arith(d, UNIT_FMA, FMA_RSUB, FORM_SSS, "F", FP_SEWS);
        6'b101000: fp_arith(d, UNIT_FMA, FMA_MADD, FORM_SSS, "VF", FP_SEWS);
        6'b101001: fp_arith(d, UNIT_FMA, FMA_NMADD, FORM_SSS, "VF", FP_SEWS);
        6'b101010: fp_arith(d, UNIT_FMA, FMA_MSUB, FORM_SSS, "VF", FP_SEWS);
        6'b101011: fp_arith(d, UNIT_FMA, FMA_NMSUB, FORM_SSS, "VF", FP_SEWS);
        6'b101100: fp_arith(d, UNIT_FMA, FMA_MACC, FORM_SSS, "VF", FP_SEWS);
        6'b101101: fp_arith(d, UNIT_FMA, FMA_NMACC, FORM_SSS, "VF", FP_SEWS);
        6'b101110: fp_arith(d, UNIT_FMA, FMA_MSAC, FORM_SSS, "VF", FP_SEWS);
        6'b101111: fp_arith(d, UNIT_FMA, FMA_NMSAC, FORM_SSS, "VF", FP_SEWS);
        6'b110000: fp_arith(d, UNIT_FMA, FMA_WADD, FORM_DSS, "VF", FP_WIDE_SEWS);
        6'b110001: fp_arith(d, UNIT_PERM, PERM_FWREDUSUM, FORM_WRED, "V", FP_WIDE_SEWS);
        6'b110010: fp_arith(d, UNIT_FMA, FMA_WSUB, FORM_DSS, "VF", FP_WIDE_SEWS);
        6'b110011: fp_arith(d, UNIT_PERM, PERM_FWREDOSUM, FORM_WRED, "V", FP_WIDE_SEWS);
        6'b110100: fp_arith(d, UNIT_FMA, FMA_WADDW, FORM_DDS, "VF", FP_WIDE_SEWS);
        6'b110110: fp_arith(d, UNIT_FMA, FMA_WSUBW, FORM_DDS, "VF", FP_WIDE_SEWS);
        6'b111000: fp_arith(d, UNIT_FMA, FMA_WMUL, FORM_DSS, "VF", FP_WIDE_SEWS);
        6'b111100: fp_arith(d, UNIT_FMA, FMA_WMACC, FORM_DSS, "VF", FP_WIDE_SEWS);
        6'b111101: fp_arith(d, UNIT_FMA, FMA_WNMACC, FORM_DSS, "VF", FP_WIDE_SEWS);
        6'b111110: fp_arith(d, UNIT_FMA, FMA_WMSAC, FORM_DSS, "VF", FP_WIDE_SEWS);
        6'b111111: fp_arith(d, UNIT_FMA, FMA_WNMSAC, FORM_DSS, "VF", FP_WIDE_SEWS);
        default:   ;
      endcase
    endfunction

    // Conversions (VFUNARY0), selected by the vs1 field
    function void decode_fcvt(inout ref_insn_t d);
      case (d.vs1)
        0: fp_arith(d, UNIT_FDIV, FDIV_CVT_XU_F, FORM_SSS, "V", FP_SEWS);
        1: fp_arith(d, UNIT_FDIV, FDIV_CVT_X_F, FORM_SSS, "V", FP_SEWS);
        2: fp_arith(d, UNIT_FDIV, FDIV_CVT_F_XU, FORM_SSS, "V", FP_SEWS);
        3: fp_arith(d, UNIT_FDIV, FDIV_CVT_F_X, FORM_SSS, "V", FP_SEWS);
        6: fp_arith(d, UNIT_FDIV, FDIV_CVT_RTZ_XU_F, FORM_SSS, "V", FP_SEWS);
        7: fp_arith(d, UNIT_FDIV, FDIV_CVT_RTZ_X_F, FORM_SSS, "V", FP_SEWS);
        8: fp_arith(d, UNIT_FDIV, FDIV_WCVT_XU_F, FORM_DSS, "V", FP_WIDE_SEWS);
        9: fp_arith(d, UNIT_FDIV, FDIV_WCVT_X_F, FORM_DSS, "V", FP_WIDE_SEWS);
        10: fp_arith(d, UNIT_FDIV, FDIV_WCVT_F_XU, FORM_DSS, "V", FP_NARROW_INT_SEWS);
        11: fp_arith(d, UNIT_FDIV, FDIV_WCVT_F_X, FORM_DSS, "V", FP_NARROW_INT_SEWS);
        12: fp_arith(d, UNIT_FDIV, FDIV_WCVT_F_F, FORM_DSS, "V", FP_WIDE_SEWS);
        14: fp_arith(d, UNIT_FDIV, FDIV_WCVT_RTZ_XU_F, FORM_DSS, "V", FP_WIDE_SEWS);
        15: fp_arith(d, UNIT_FDIV, FDIV_WCVT_RTZ_X_F, FORM_DSS, "V", FP_WIDE_SEWS);
        16: fp_arith(d, UNIT_FDIV, FDIV_NCVT_XU_F, FORM_SDS, "V", FP_NARROW_INT_SEWS);
        17: fp_arith(d, UNIT_FDIV, FDIV_NCVT_X_F, FORM_SDS, "V", FP_NARROW_INT_SEWS);
        18: fp_arith(d, UNIT_FDIV, FDIV_NCVT_F_XU, FORM_SDS, "V", FP_WIDE_SEWS);
        19: fp_arith(d, UNIT_FDIV, FDIV_NCVT_F_X, FORM_SDS, "V", FP_WIDE_SEWS);
        20: fp_arith(d, UNIT_FDIV, FDIV_NCVT_F_F, FORM_SDS, "V", FP_WIDE_SEWS);
        21: fp_arith(d, UNIT_FDIV, FDIV_NCVT_ROD_F_F, FORM_SDS, "V", FP_WIDE_SEWS);
        22: fp_arith(d, UNIT_FDIV, FDIV_NCVT_RTZ_XU_F, FORM_SDS, "V", FP_NARROW_INT_SEWS);
        23: fp_arith(d, UNIT_FDIV, FDIV_NCVT_RTZ_X_F, FORM_SDS, "V", FP_NARROW_INT_SEWS);
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------
    // Legality

    function bit legal_arith(ref_insn_t d, bit [2:0] frm);
      int  sew = cur_sew();
      real lmul = cur_lmul();
      bit  masked_v0 = !d.vm && d.vd == 0;

      // Every OP-V instruction needs a valid vtype and vstart 0
      if (vill() || vstart != 0) return 0;

      if (d.fp) begin
        if (!d.fp_sews[vtype[4:3]]) return 0;
        if (frm > 3'd4) return 0;
      end

      case (d.form)
        FORM_SSS, FORM_MERGE, FORM_CARRY: begin
          if (masked_v0) return 0;
          if (lmul > 1.0) begin
            if (!aligned(d.vd, lmul) || !aligned(d.vs2, lmul)) return 0;
            if (d.use_vs1 && !aligned(d.vs1, lmul)) return 0;
          end
        end

        FORM_MSS: begin
          if (d.vd != d.vs2 && overlapped(d.vd, 1.0, d.vs2, lmul)) return 0;
          if (!aligned(d.vs2, lmul)) return 0;
          if (d.use_vs1) begin
            if (d.vd != d.vs1 && overlapped(d.vd, 1.0, d.vs1, lmul)) return 0;
            if (!aligned(d.vs1, lmul)) return 0;
          end
        end

        FORM_DSS, FORM_DDS: begin
          if (lmul > 4.0 || sew * 2 > ELEN) return 0;
          if (!aligned(d.vd, lmul * 2) || masked_v0) return 0;
          if (d.form == FORM_DSS) begin
            if (!aligned(d.vs2, lmul)) return 0;
            if (!wide_source_ok(d.vd, d.vs2, lmul)) return 0;
          end else if (!aligned(d.vs2, lmul * 2)) begin
            return 0;
          end
          if (d.use_vs1) begin
            if (!aligned(d.vs1, lmul)) return 0;
            if (!wide_source_ok(d.vd, d.vs1, lmul)) return 0;
          end
        end

        FORM_SDS: begin
          if (lmul > 4.0 || sew * 2 > ELEN) return 0;
          if (!aligned(d.vs2, lmul * 2) || !aligned(d.vd, lmul) || masked_v0) return 0;
          if (d.vd != d.vs2 && overlapped(d.vd, lmul, d.vs2, lmul * 2)) return 0;
          if (d.use_vs1 && !aligned(d.vs1, lmul)) return 0;
        end

        FORM_EXT: begin
          real source_lmul = lmul / d.ext_div;
          if (sew / d.ext_div < 8) return 0;
          if (d.vd == d.vs2 || masked_v0) return 0;
          if (source_lmul < 0.125 || source_lmul > 8.0) return 0;
          if (!aligned(d.vd, lmul) || !aligned(d.vs2, source_lmul)) return 0;
          if (source_lmul < 1.0) begin
            if (overlapped(d.vd, lmul, d.vs2, source_lmul)) return 0;
          end else if (overlapped_widen(d.vd, lmul, d.vs2, source_lmul)) begin
            return 0;
          end
        end

        FORM_RED, FORM_WRED: begin
          if (d.form == FORM_WRED && sew * 2 > ELEN) return 0;
          if (!aligned(d.vs2, lmul)) return 0;
        end

        FORM_MASK_LOGIC, FORM_MV_X_S, FORM_MV_S_X, FORM_MASK_SCALAR: ;

        FORM_SLIDE_UP, FORM_SLIDE_DOWN: begin
          if (!aligned(d.vs2, lmul) || !aligned(d.vd, lmul) || masked_v0) return 0;
          if (d.form == FORM_SLIDE_UP && d.vd == d.vs2) return 0;
        end

        FORM_GATHER: begin
          if (!aligned(d.vd, lmul) || !aligned(d.vs2, lmul) || masked_v0) return 0;
          if (d.vd == d.vs2) return 0;
          if (d.use_vs1 && (!aligned(d.vs1, lmul) || d.vd == d.vs1)) return 0;
        end

        FORM_GATHER16: begin
          real index_lmul = 16.0 / sew * lmul;
          if (index_lmul < 0.125 || index_lmul > 8.0) return 0;
          if (!aligned(d.vd, lmul) || !aligned(d.vs2, lmul) || !aligned(d.vs1, index_lmul))
            return 0;
          if (overlapped(d.vd, lmul, d.vs1, index_lmul)) return 0;
          if (d.vd == d.vs2 || masked_v0) return 0;
        end

        FORM_COMPRESS: begin
          if (!aligned(d.vd, lmul) || !aligned(d.vs2, lmul)) return 0;
          if (d.vd == d.vs2 || overlapped(d.vd, lmul, d.vs1, 1.0)) return 0;
        end

        FORM_MVNR: begin
          int count = d.vs1 + 1;
          if (!aligned(d.vd, real'(count)) || !aligned(d.vs2, real'(count))) return 0;
        end

        FORM_MASK_SET: begin
          if (masked_v0 || d.vd == d.vs2) return 0;
        end

        FORM_IOTA: begin
          if (masked_v0 || !aligned(d.vd, lmul)) return 0;
          if (overlapped(d.vd, lmul, d.vs2, 1.0)) return 0;
        end

        FORM_VID: begin
          if (masked_v0 || !aligned(d.vd, lmul)) return 0;
        end

        default: return 0;
      endcase
      return 1;
    endfunction

    // Overlap rule between a double-width destination and a single-width source
    function bit wide_source_ok(int vd, int source, real lmul);
      if (lmul < 1.0) return !overlapped(vd, lmul * 2, source, lmul);
      return !overlapped_widen(vd, lmul * 2, source, lmul);
    endfunction

    function bit legal_mem(ref_insn_t d);
      int  sew = cur_sew();
      real lmul = cur_lmul();
      int  fields = int'(d.nf) + 1;
      bit  load = d.kind == KIND_LOAD;

      // Whole-register accesses ignore vtype and vstart
      if (d.umop == UMOP_WHOLE && d.mop == MOP_UNIT) return aligned(d.vd, real'(fields));

      if (vill()) return 0;

      if (d.mop == MOP_UNIT || d.mop == MOP_STRIDED) begin
        real emul = (d.umop == UMOP_MASK && d.mop == MOP_UNIT) ? 1.0 : real'(d.eew) / sew * lmul;
        int  regs = emul < 1.0 ? 1 : int'(emul);
        if (emul < 0.125 || emul > 8.0) return 0;
        if (!aligned(d.vd, emul)) return 0;
        if (fields * regs > 8 || d.vd + fields * regs > 32) return 0;
        if (load && !d.vm && d.vd == 0) return 0;
        return 1;
      end

      // Indexed: eew is the index width, data at SEW
      begin
        real index_emul = real'(d.eew) / sew * lmul;
        int  regs = lmul < 1.0 ? 1 : int'(lmul);
        if (index_emul < 0.125 || index_emul > 8.0) return 0;
        if (!aligned(d.vd, lmul) || !aligned(d.vs2, index_emul)) return 0;
        if (fields * regs > 8 || d.vd + fields * regs > 32) return 0;
        if (!load) return 1;
        for (int field = 0; field < fields; field++) begin
          int segment_vd = d.vd + regs * field;
          if (d.eew > sew) begin
            if (segment_vd != d.vs2 && overlapped(segment_vd, lmul, d.vs2, index_emul)) return 0;
          end else if (d.eew < sew) begin
            if (index_emul < 1.0) begin
              if (overlapped(segment_vd, lmul, d.vs2, index_emul)) return 0;
            end else if (overlapped_widen(segment_vd, lmul, d.vs2, index_emul)) begin
              return 0;
            end
          end
          if (fields >= 2 && overlapped(segment_vd, lmul, d.vs2, index_emul)) return 0;
        end
        if (!d.vm && d.vd == 0) return 0;
        return 1;
      end
    endfunction

    // ------------------------------------------------------------------
    // Execution

    function ref_resp_t step(issue_req_t req);
      ref_insn_t d = decode(req.insn);
      ref_resp_t resp;

      if (d.kind == KIND_ILLEGAL) return illegal(req);

      case (d.kind)
        KIND_VSET: resp = exec_vset(req);
        KIND_CSR:  resp = exec_csr(d, req);
        KIND_LOAD, KIND_STORE: begin
          if (!legal_mem(d)) return illegal(req);
          if (d.mop == MOP_UNIT && (d.umop == UMOP_WHOLE || d.nf == 3'd0))
            resp = exec_unit_stride(d, req);
          else resp = exec_mem(d, req);
        end
        default: begin
          if (!legal_arith(d, req.frm)) return illegal(req);
          case (d.unit)
            UNIT_IALU: resp = exec_ialu(d, req);
            UNIT_IMUL: resp = exec_imul(d, req);
            UNIT_FMA:  resp = exec_fma(d, req);
            UNIT_FDIV: resp = exec_fdiv(d, req);
            UNIT_PERM: resp = exec_perm(d, req);
            default: begin
              $error("mvu_ref: no model for unit %s of instruction %08x", d.unit.name(), req.insn);
              return illegal(req);
            end
          endcase
        end
      endcase
      return resp;
    endfunction

    function ref_resp_t retire(bit [63:0] scalar);
      ref_resp_t resp;
      resp.trap = 1'b0;
      resp.cause = cause_e'(0);
      resp.tval = '0;
      resp.vstart = '0;
      resp.fflags = '0;
      resp.vxsat = 1'b0;
      resp.vl = vl;
      resp.scalar = scalar;
      return resp;
    endfunction

    function ref_resp_t trap(cause_e cause, bit [63:0] tval);
      ref_resp_t resp = retire('0);
      resp.trap   = 1'b1;
      resp.cause  = cause;
      resp.tval   = tval;
      resp.vstart = vstart;
      return resp;
    endfunction

    function ref_resp_t illegal(issue_req_t req);
      return trap(CAUSE_ILLEGAL_INSN, {32'd0, req.insn});
    endfunction

    // vsetvl, vsetvli, vsetivli
    function ref_resp_t exec_vset(issue_req_t req);
      bit [31:0] insn = req.insn;
      bit [4:0] rd = insn[11:7];
      bit [4:0] rs1 = insn[19:15];
      bit keep_vl_request;
      bit [63:0] avl;
      bit [63:0] new_type;
      int old_vlmax = vill() ? 0 : vlmax_of(vtype);
      int new_vlmax;
      int sew;
      bit bad;

      if (insn[31] == 1'b0) begin
        new_type = {53'd0, insn[30:20]};
        avl = req.rs1;
        keep_vl_request = rs1 == 5'd0;
      end else if (insn[30] == 1'b1) begin
        new_type = {54'd0, insn[29:20]};
        avl = {59'd0, rs1};
        keep_vl_request = 1'b0;
      end else begin
        new_type = req.rs2;
        avl = req.rs1;
        keep_vl_request = rs1 == 5'd0;
      end

      // vill for reserved LMUL or SEW, SEW above LMUL * ELEN, any reserved bit,
      // and an x0, x0 form that would change VLMAX
      sew = 8 << new_type[5:3];
      new_vlmax = vlmax_of(new_type);
      bad = new_type[2:0] == 3'd4 || new_type[5:3] > 3'd3 || new_type[63:8] != '0;
      if (!bad) begin
        case (new_type[2:0])
          3'd5: bad = sew > ELEN / 8;
          3'd6: bad = sew > ELEN / 4;
          3'd7: bad = sew > ELEN / 2;
          default: ;
        endcase
      end
      if (!bad && keep_vl_request && rd == 5'd0 && old_vlmax != new_vlmax) bad = 1'b1;

      if (bad) begin
        vtype = VTYPE_VILL;
        vl = '0;
      end else begin
        vtype = new_type;

        // x0, x0 keeps vl, rd only asks for VLMAX
        if (!keep_vl_request) vl = (avl < 64'(new_vlmax)) ? VL_W'(avl) : VL_W'(new_vlmax);
        else if (rd != 5'd0) vl = VL_W'(new_vlmax);
      end
      vstart = '0;
      return retire({{(64 - VL_W) {1'b0}}, vl});
    endfunction

    // Zicsr instructions on the vector CSRs
    function ref_resp_t exec_csr(ref_insn_t d, issue_req_t req);
      bit [2:0] funct3 = d.funct3;
      bit [4:0] rs1 = 5'(d.vs1);
      bit [63:0] source = funct3[2] ? {59'd0, rs1} : req.rs1;
      bit write = (funct3[1:0] == 2'b01) || rs1 != 5'd0;
      bit [63:0] old_value;
      bit [63:0] new_value;

      case (d.csr)
        CSR_VSTART: old_value = {{(64 - VSTART_W) {1'b0}}, vstart};
        CSR_VXSAT: old_value = {63'd0, vxsat};
        CSR_VXRM: old_value = {62'd0, vxrm};
        CSR_VCSR: old_value = {61'd0, vxrm, vxsat};
        CSR_VL: old_value = {{(64 - VL_W) {1'b0}}, vl};
        CSR_VTYPE: old_value = vtype;
        default: old_value = 64'(VLENB);
      endcase

      // vl, vtype and vlenb are read-only
      if (write && d.csr[11:10] == 2'b11) return illegal(req);

      case (funct3[1:0])
        2'b01:   new_value = source;
        2'b10:   new_value = old_value | source;
        default: new_value = old_value & ~source;
      endcase

      if (write) begin
        case (d.csr)
          CSR_VSTART: vstart = new_value[VSTART_W-1:0];
          CSR_VXSAT: vxsat = new_value[0];
          CSR_VXRM: vxrm = new_value[1:0];
          CSR_VCSR: begin
            vxrm  = new_value[2:1];
            vxsat = new_value[0];
          end
          default: ;
        endcase
      end
      return retire(old_value);
    endfunction

    // Unit-stride, mask, whole-register and fault-only-first accesses. Each
    // element is checked for alignment, then translated; the lowest faulting
    // element stops the access with the elements below it done.
    function ref_resp_t exec_unit_stride(ref_insn_t d, issue_req_t req);
      bit load = d.kind == KIND_LOAD;
      int width = d.eew;
      int bytes;
      int count;
      bit masked;

      case (d.umop)
        UMOP_WHOLE: count = (int'(d.nf) + 1) * VLENB / (width / 8);
        UMOP_MASK: count = (int'(vl) + 7) / 8;
        default: count = int'(vl);
      endcase
      bytes  = width / 8;
      masked = !d.vm && d.umop != UMOP_WHOLE && d.umop != UMOP_MASK;

      for (int i = int'(vstart); i < count; i++) begin
        bit [63:0] vaddr = req.rs1 + 64'(i * bytes);
        bit [PADDR_W-1:0] paddr;
        tlb_status_e status;
        cause_e cause;
        bit fault = 1'b0;

        if (masked && !mask_bit(0, i)) continue;

        if ((vaddr % 64'(bytes)) != 0) begin
          fault = 1'b1;
          cause = load ? CAUSE_LD_MISALIGN : CAUSE_ST_MISALIGN;
        end else if (!translate(vaddr, !load, paddr, status)) begin
          fault = 1'b1;
          if (status == TLB_ACCESS_FAULT) cause = load ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
          else cause = load ? CAUSE_LD_PAGE : CAUSE_ST_PAGE;
        end

        if (fault) begin
          if (d.umop == UMOP_FF && i != 0) begin
            vl = VL_W'(i);
            break;
          end
          vstart = VSTART_W'(i);
          return trap(cause, vaddr);
        end

        if (load) begin
          bit [63:0] value = '0;
          for (int k = 0; k < bytes; k++) value[8*k+:8] = read_byte(paddr + PADDR_W'(k));
          write_elem(d.vd, i, width, value);
        end else begin
          bit [63:0] value = read_elem(d.vd, i, width);
          for (int k = 0; k < bytes; k++) mem[paddr+PADDR_W'(k)] = value[8*k+:8];
        end
      end
      vstart = '0;
      return retire('0);
    endfunction

    // Integer ALU: arithmetic, compares, merges, carries, widening,
    // narrowing shifts, extension and whole-register moves
    function ref_resp_t exec_ialu(ref_insn_t d, issue_req_t req);
      int sew = cur_sew();
      ialu_op_e op = ialu_op_e'(d.op);
      bit [63:0] scalar;
      bit saturated = 1'b0;
      ref_resp_t resp;

      case (d.opnd)
        OPND_XREG: scalar = req.rs1 & width_mask(sew);
        OPND_SIMM: scalar = sext(64'(d.vs1), 5) & width_mask(sew);
        OPND_UIMM: scalar = 64'(d.vs1);
        OPND_FREG: scalar = fp_scalar(req.rs1, sew);
        default:   scalar = '0;
      endcase

      if (d.form == FORM_MVNR) begin
        for (int k = 0; k <= d.vs1; k++) vreg[d.vd+k] = vreg[d.vs2+k];
        vstart = '0;
        return retire('0);
      end

      for (int i = 0; i < int'(vl); i++) begin
        bit [63:0] a;
        bit [63:0] b;

        case (d.form)
          FORM_MERGE: begin
            b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
            a = read_elem(d.vs2, i, sew);
            write_elem(d.vd, i, sew, (d.vm || mask_bit(0, i)) ? b : a);
          end

          FORM_CARRY: begin
            bit [64:0] sum;
            b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
            a = read_elem(d.vs2, i, sew);
            if (op == IALU_ADC) sum = 65'(a) + 65'(b) + 65'(mask_bit(0, i));
            else sum = 65'(a) - 65'(b) - 65'(mask_bit(0, i));
            write_elem(d.vd, i, sew, sum[63:0]);
          end

          FORM_MSS: begin
            b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
            a = read_elem(d.vs2, i, sew);
            if (op == IALU_MADC || op == IALU_MSBC) begin
              bit carry = !d.vm && mask_bit(0, i);
              bit [65:0] total = 66'(b) + 66'(carry);
              if (op == IALU_MADC) write_mask_bit(d.vd, i, ((66'(a) + total) >> sew) != 0);
              else write_mask_bit(d.vd, i, 66'(a) < total);
            end else if (active(d, i)) begin
              write_mask_bit(d.vd, i, compare(op, a, b, sew));
            end
          end

          FORM_SSS: begin
            if (!active(d, i)) continue;
            b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
            a = read_elem(d.vs2, i, sew);
            if (d.fixed) write_elem(d.vd, i, sew, fixed_alu(op, a, b, sew, saturated));
            else write_elem(d.vd, i, sew, alu(op, a, b, sew));
          end

          FORM_DSS, FORM_DDS: begin
            bit sign = op == IALU_WADD || op == IALU_WSUB;
            bit [63:0] wide;
            if (!active(d, i)) continue;
            b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
            b = sign ? sext(b, sew) : b;
            if (d.form == FORM_DSS) begin
              a = read_elem(d.vs2, i, sew);
              a = sign ? sext(a, sew) : a;
            end else begin
              a = read_elem(d.vs2, i, 2 * sew);
            end
            wide = (op == IALU_WADD || op == IALU_WADDU) ? a + b : a - b;
            write_elem(d.vd, i, 2 * sew, wide & width_mask(2 * sew));
          end

          FORM_SDS: begin
            int shift;
            if (!active(d, i)) continue;
            b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
            a = read_elem(d.vs2, i, 2 * sew);
            shift = int'(b & 64'(2 * sew - 1));
            if (op == IALU_NCLIP || op == IALU_NCLIPU) begin
              write_elem(d.vd, i, sew, narrow_clip(op == IALU_NCLIP, a, shift, sew, saturated));
              continue;
            end
            if (op == IALU_NSRA) a = 64'($signed(sext(a, 2 * sew)) >>> shift);
            else a = a >> shift;
            write_elem(d.vd, i, sew, a & width_mask(sew));
          end

          FORM_EXT: begin
            int source = sew / d.ext_div;
            if (!active(d, i)) continue;
            a = read_elem(d.vs2, i, source);
            if (op == IALU_SEXT) a = sext(a, source) & width_mask(sew);
            write_elem(d.vd, i, sew, a);
          end

          default: ;
        endcase
      end
      vstart = '0;
      resp = retire('0);
      resp.vxsat = saturated;
      vxsat |= saturated;
      return resp;
    endfunction

    function bit [63:0] alu(ialu_op_e op, bit [63:0] a, bit [63:0] b, int sew);
      int shift = int'(b & 64'(sew - 1));
      longint signed_a = $signed(sext(a, sew));
      longint signed_b = $signed(sext(b, sew));
      bit [63:0] result;
      case (op)
        IALU_ADD:  result = a + b;
        IALU_SUB:  result = a - b;
        IALU_RSUB: result = b - a;
        IALU_AND:  result = a & b;
        IALU_OR:   result = a | b;
        IALU_XOR:  result = a ^ b;
        IALU_SLL:  result = a << shift;
        IALU_SRL:  result = a >> shift;
        IALU_SRA:  result = 64'(signed_a >>> shift);
        IALU_MINU: result = a < b ? a : b;
        IALU_MIN:  result = signed_a < signed_b ? a : b;
        IALU_MAXU: result = a > b ? a : b;
        IALU_MAX:  result = signed_a > signed_b ? a : b;
        default:   result = b;
      endcase
      return result & width_mask(sew);
    endfunction

    function bit compare(ialu_op_e op, bit [63:0] a, bit [63:0] b, int sew);
      longint signed_a = $signed(sext(a, sew));
      longint signed_b = $signed(sext(b, sew));
      case (op)
        IALU_MSEQ: return a == b;
        IALU_MSNE: return a != b;
        IALU_MSLTU: return a < b;
        IALU_MSLT: return signed_a < signed_b;
        IALU_MSLEU: return a <= b;
        IALU_MSLE: return signed_a <= signed_b;
        IALU_MSGTU: return a > b;
        default: return signed_a > signed_b;
      endcase
    endfunction

    // ------------------------------------------------------------------
    // Fixed point

    // Rounding increment for a right shift of value by shift bits under vxrm
    function bit round_bit(bit [127:0] value, int shift);
      bit [127:0] below;
      if (shift <= 0) return 1'b0;
      below = value & ~(~128'd0 << (shift - 1));
      case (vxrm)
        2'd0: return value[shift-1];
        2'd1: return value[shift-1] && (below != 0 || value[shift]);
        2'd2: return 1'b0;
        default: return !value[shift] && (value[shift-1] || below != 0);
      endcase
    endfunction

    function bit [127:0] shift_round(bit [127:0] value, int shift, bit arithmetic);
      bit [127:0] shifted;
      if (shift <= 0) return value;
      if (arithmetic) shifted = 128'($signed(value) >>> shift);
      else shifted = value >> shift;
      return shifted + 128'(round_bit(value, shift));
    endfunction

    function bit [127:0] sext128(bit [63:0] value, int width);
      bit [127:0] wide = 128'(value & width_mask(width));
      if (value[width-1]) wide |= ~128'd0 << width;
      return wide;
    endfunction

    // Clamp a signed 128-bit value to a signed or unsigned field of width bits
    function bit [63:0] clamp(bit [127:0] value, int width, bit is_signed, inout bit saturated);
      longint unsigned umax = width_mask(width);
      bit [127:0] high = is_signed ? 128'(umax >> 1) : 128'(umax);
      bit [127:0] low = is_signed ? ~128'(umax >> 1) : 128'd0;
      if ($signed(value) > $signed(high)) begin
        saturated = 1'b1;
        return high[63:0];
      end
      if ($signed(value) < $signed(low)) begin
        saturated = 1'b1;
        return low[63:0] & width_mask(width);
      end
      return value[63:0] & width_mask(width);
    endfunction

    function bit [63:0] fixed_alu(ialu_op_e op, bit [63:0] a, bit [63:0] b, int sew,
                                  inout bit saturated);
      bit [127:0] ua = 128'(a & width_mask(sew));
      bit [127:0] ub = 128'(b & width_mask(sew));
      bit [127:0] sa = sext128(a, sew);
      bit [127:0] sb = sext128(b, sew);
      int shift = int'(b & 64'(sew - 1));
      bit [127:0] result;
      case (op)
        IALU_SADDU: return clamp(ua + ub, sew, 1'b0, saturated);
        IALU_SADD: return clamp(sa + sb, sew, 1'b1, saturated);
        IALU_SSUBU: return clamp(ua - ub, sew, 1'b0, saturated);
        IALU_SSUB: return clamp(sa - sb, sew, 1'b1, saturated);
        IALU_AADDU: result = shift_round(ua + ub, 1, 1'b0);
        IALU_AADD: result = shift_round(sa + sb, 1, 1'b1);
        IALU_ASUBU: result = shift_round(ua - ub, 1, 1'b1);
        IALU_ASUB: result = shift_round(sa - sb, 1, 1'b1);
        IALU_SSRL: result = shift_round(ua, shift, 1'b0);
        default: result = shift_round(sa, shift, 1'b1);
      endcase
      return result[63:0] & width_mask(sew);
    endfunction

    // vnclip and vnclipu: a holds the 2 * SEW source
    function bit [63:0] narrow_clip(bit is_signed, bit [63:0] a, int shift, int sew,
                                    inout bit saturated);
      bit [127:0] source = is_signed ? sext128(a, 2 * sew) : 128'(a & width_mask(2 * sew));
      return clamp(shift_round(source, shift, is_signed), sew, is_signed, saturated);
    endfunction

    // ------------------------------------------------------------------
    // Integer multiply and divide

    function ref_resp_t exec_imul(ref_insn_t d, issue_req_t req);
      int sew = cur_sew();
      imul_op_e op = imul_op_e'(d.op);
      bit [63:0] scalar = req.rs1 & width_mask(sew);
      bit saturated = 1'b0;
      ref_resp_t resp;

      for (int i = 0; i < int'(vl); i++) begin
        bit [63:0] a;
        bit [63:0] b;
        if (!active(d, i)) continue;
        b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
        a = read_elem(d.vs2, i, sew);
        if (d.form == FORM_DSS)
          write_elem(d.vd, i, 2 * sew, wide_multiply(op, a, b, read_elem(d.vd, i, 2 * sew), sew));
        else
          write_elem(d.vd, i, sew, multiply(op, a, b, read_elem(d.vd, i, sew), sew, saturated));
      end
      vstart = '0;
      resp = retire('0);
      resp.vxsat = saturated;
      vxsat |= saturated;
      return resp;
    endfunction

    // a is vs2, b is vs1 or the scalar, c the old destination
    function bit [63:0] multiply(imul_op_e op, bit [63:0] a, bit [63:0] b, bit [63:0] c, int sew,
                                 inout bit saturated);
      bit [127:0] ua = 128'(a & width_mask(sew));
      bit [127:0] ub = 128'(b & width_mask(sew));
      bit [127:0] sa = sext128(a, sew);
      bit [127:0] sb = sext128(b, sew);
      bit [127:0] product;
      longint signed_a = $signed(sext(a, sew));
      longint signed_b = $signed(sext(b, sew));
      bit [63:0] result;
      case (op)
        IMUL_MUL: result = a * b;
        IMUL_MULH: begin
          product = sa * sb;
          result = 64'(product >> sew);
        end
        IMUL_MULHU: begin
          product = ua * ub;
          result = 64'(product >> sew);
        end
        IMUL_MULHSU: begin
          product = sa * ub;
          result = 64'(product >> sew);
        end
        IMUL_DIVU: result = ub == 0 ? ~64'd0 : 64'(ua / ub);
        IMUL_REMU: result = ub == 0 ? a : 64'(ua % ub);
        IMUL_DIV: begin
          if (ub == 0) result = ~64'd0;
          else if (signed_b == -1 && ua == (128'd1 << (sew - 1))) result = a;
          else result = 64'(signed_a / signed_b);
        end
        IMUL_REM: begin
          if (ub == 0) result = a;
          else if (signed_b == -1) result = 64'd0;
          else result = 64'(signed_a % signed_b);
        end
        IMUL_MACC: result = b * a + c;
        IMUL_NMSAC: result = c - b * a;
        IMUL_MADD: result = b * c + a;
        IMUL_NMSUB: result = a - b * c;
        default: begin
          // vsmul: only -1.0 * -1.0 overflows
          product = shift_round(sa * sb, sew - 1, 1'b1);
          return clamp(product, sew, 1'b1, saturated);
        end
      endcase
      return result & width_mask(sew);
    endfunction

    function bit [63:0] wide_multiply(imul_op_e op, bit [63:0] a, bit [63:0] b, bit [63:0] c,
                                      int sew);
      bit [127:0] ua = 128'(a & width_mask(sew));
      bit [127:0] ub = 128'(b & width_mask(sew));
      bit [127:0] sa = sext128(a, sew);
      bit [127:0] sb = sext128(b, sew);
      bit [127:0] product;
      case (op)
        IMUL_WMULU, IMUL_WMACCU: product = ua * ub;
        IMUL_WMUL, IMUL_WMACC: product = sa * sb;
        IMUL_WMULSU: product = sa * ub;
        IMUL_WMACCSU: product = ua * sb;
        default: product = sa * ub;
      endcase
      if (op inside {IMUL_WMACCU, IMUL_WMACC, IMUL_WMACCSU, IMUL_WMACCUS})
        product = product + 128'(c);
      return product[63:0] & width_mask(2 * sew);
    endfunction

    // ------------------------------------------------------------------
    // Floating point. The element functions of mvu_ref_fp_pkg pick the
    // source and result widths of each operation, we only read and write the
    // elements at those widths.

    function ref_resp_t exec_fma(ref_insn_t d, issue_req_t req);
      int sew = cur_sew();
      int width = d.form == FORM_SSS ? sew : 2 * sew;
      bit [63:0] scalar = fp_scalar(req.rs1, sew);
      bit [4:0] flags = '0;
      ref_resp_t resp;

      for (int i = 0; i < int'(vl); i++) begin
        bit [63:0] a;
        bit [63:0] b;
        bit [63:0] c;
        mvu_ref_fp_pkg::fp_result_t r;
        if (!active(d, i)) continue;
        b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
        a = read_elem(d.vs2, i, d.form == FORM_DDS ? width : sew);
        c = read_elem(d.vd, i, width);
        r = mvu_ref_fp_pkg::fma_element(fma_op_e'(d.op), a, b, c, sew, req.frm);
        flags |= r.flags;
        write_elem(d.vd, i, width, r.value & width_mask(width));
      end
      vstart = '0;
      resp = retire('0);
      resp.fflags = flags;
      return resp;
    endfunction

    function ref_resp_t exec_fdiv(ref_insn_t d, issue_req_t req);
      int sew = cur_sew();
      int source = d.form == FORM_SDS ? 2 * sew : sew;
      int target = d.form == FORM_DSS ? 2 * sew : sew;
      bit [63:0] scalar = fp_scalar(req.rs1, sew);
      bit [4:0] flags = '0;
      ref_resp_t resp;

      for (int i = 0; i < int'(vl); i++) begin
        bit [63:0] a;
        bit [63:0] b;
        mvu_ref_fp_pkg::fp_result_t r;
        if (!active(d, i)) continue;
        b = d.opnd == OPND_VEC ? read_elem(d.vs1, i, sew) : scalar;
        a = read_elem(d.vs2, i, source);
        r = mvu_ref_fp_pkg::fdiv_element(fdiv_op_e'(d.op), a, b, sew, req.frm);
        flags |= r.flags;
        if (d.form == FORM_MSS) write_mask_bit(d.vd, i, r.value[0]);
        else write_elem(d.vd, i, target, r.value & width_mask(target));
      end
      vstart = '0;
      resp = retire('0);
      resp.fflags = flags;
      return resp;
    endfunction

    // Permutation unit, and strided, indexed and segment accesses
    `include "mvu_ref_perm.svh"
    `include "mvu_ref_mem.svh"

  endclass

endpackage
