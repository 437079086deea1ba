// Shared state, instruction encoders and test program items of tb_top
package mvu_tb_pkg;
  import mvu_pkg::*;
  import mvu_ref_pkg::*;

  // The item builders carry no_inline_task. Verilator otherwise copies each
  // one into every call site of every test, which made the testbench's test
  // coroutine too large to compile in reasonable time.

  // Seeded generator, so a test replays exactly from +seed whatever the
  // simulator does with its own random state
  class tb_rand;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
      void'(next64());
    endfunction

    function bit [63:0] next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function bit [31:0] next();
      bit [63:0] value = next64();
      return value[63:32];
    endfunction

    // Inclusive range
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction

    function int pick(int choices[$]);
      return choices[range(0, choices.size() - 1)];
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Program items

  typedef enum int {
    IT_VEC,
    IT_SCALAR_LD,
    IT_SCALAR_ST,
    IT_DRAIN,
    IT_CHECK,
    IT_UNMAP,
    IT_KILL
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    bit [31:0]  insn;
    bit [63:0]  rs1;
    bit [63:0]  rs2;
    bit [2:0]   frm;
    bit [63:0]  addr;
    int         size;
    bit [63:0]  data;
    string      text;
  } prog_item_t;

  // What Spike logged for one replayed instruction
  typedef struct {
    byte unsigned  kind;
    int            number;
    bit [VLEN-1:0] value;
    bit [63:0]     addr;
    int            size;
  } spike_effect_t;

  typedef enum int {
    TRAP_SKIP_CLEAR,
    TRAP_SKIP,
    TRAP_RETRY
  } trap_policy_e;

  // Opcodes and fields
  localparam bit [6:0] OP_V = 7'h57;
  localparam bit [6:0] OP_LOAD_FP = 7'h07;
  localparam bit [6:0] OP_STORE_FP = 7'h27;
  localparam bit [6:0] OP_SYSTEM = 7'h73;

  localparam bit [2:0] F3_IVV = 3'd0;
  localparam bit [2:0] F3_FVV = 3'd1;
  localparam bit [2:0] F3_MVV = 3'd2;
  localparam bit [2:0] F3_IVI = 3'd3;
  localparam bit [2:0] F3_IVX = 3'd4;
  localparam bit [2:0] F3_FVF = 3'd5;
  localparam bit [2:0] F3_MVX = 3'd6;

  // Integer funct6 values
  localparam bit [5:0] F6_VADD = 6'b000000;
  localparam bit [5:0] F6_VSUB = 6'b000010;
  localparam bit [5:0] F6_VRSUB = 6'b000011;
  localparam bit [5:0] F6_VMINU = 6'b000100;
  localparam bit [5:0] F6_VMIN = 6'b000101;
  localparam bit [5:0] F6_VMAXU = 6'b000110;
  localparam bit [5:0] F6_VMAX = 6'b000111;
  localparam bit [5:0] F6_VAND = 6'b001001;
  localparam bit [5:0] F6_VOR = 6'b001010;
  localparam bit [5:0] F6_VXOR = 6'b001011;
  localparam bit [5:0] F6_VADC = 6'b010000;
  localparam bit [5:0] F6_VMADC = 6'b010001;
  localparam bit [5:0] F6_VSBC = 6'b010010;
  localparam bit [5:0] F6_VMSBC = 6'b010011;
  localparam bit [5:0] F6_VMERGE = 6'b010111;
  localparam bit [5:0] F6_VMSEQ = 6'b011000;
  localparam bit [5:0] F6_VMSNE = 6'b011001;
  localparam bit [5:0] F6_VMSLTU = 6'b011010;
  localparam bit [5:0] F6_VMSLT = 6'b011011;
  localparam bit [5:0] F6_VMSLEU = 6'b011100;
  localparam bit [5:0] F6_VMSLE = 6'b011101;
  localparam bit [5:0] F6_VMSGTU = 6'b011110;
  localparam bit [5:0] F6_VMSGT = 6'b011111;
  localparam bit [5:0] F6_VSADDU = 6'b100000;
  localparam bit [5:0] F6_VSLL = 6'b100101;
  localparam bit [5:0] F6_VMVNR = 6'b100111;
  localparam bit [5:0] F6_VSRL = 6'b101000;
  localparam bit [5:0] F6_VSRA = 6'b101001;
  localparam bit [5:0] F6_VNSRL = 6'b101100;
  localparam bit [5:0] F6_VNSRA = 6'b101101;

  // OPMVV / OPMVX funct6 values
  localparam bit [5:0] F6_VWADDU = 6'b110000;
  localparam bit [5:0] F6_VWADD = 6'b110001;
  localparam bit [5:0] F6_VWSUBU = 6'b110010;
  localparam bit [5:0] F6_VWSUB = 6'b110011;
  localparam bit [5:0] F6_VWADDU_W = 6'b110100;
  localparam bit [5:0] F6_VWADD_W = 6'b110101;
  localparam bit [5:0] F6_VWSUBU_W = 6'b110110;
  localparam bit [5:0] F6_VWSUB_W = 6'b110111;
  localparam bit [5:0] F6_VXUNARY0 = 6'b010010;
  localparam bit [5:0] F6_VWXUNARY0 = 6'b010000;
  localparam bit [5:0] F6_VMUL = 6'b100101;

  // Multiply and divide (OPMVV / OPMVX)
  localparam bit [5:0] F6_VDIVU = 6'b100000;
  localparam bit [5:0] F6_VDIV = 6'b100001;
  localparam bit [5:0] F6_VREMU = 6'b100010;
  localparam bit [5:0] F6_VREM = 6'b100011;
  localparam bit [5:0] F6_VMULHU = 6'b100100;
  localparam bit [5:0] F6_VMULHSU = 6'b100110;
  localparam bit [5:0] F6_VMULH = 6'b100111;
  localparam bit [5:0] F6_VMADD = 6'b101001;
  localparam bit [5:0] F6_VNMSUB = 6'b101011;
  localparam bit [5:0] F6_VMACC = 6'b101101;
  localparam bit [5:0] F6_VNMSAC = 6'b101111;
  localparam bit [5:0] F6_VWMULU = 6'b111000;
  localparam bit [5:0] F6_VWMULSU = 6'b111010;
  localparam bit [5:0] F6_VWMUL = 6'b111011;
  localparam bit [5:0] F6_VWMACCU = 6'b111100;
  localparam bit [5:0] F6_VWMACC = 6'b111101;
  localparam bit [5:0] F6_VWMACCUS = 6'b111110;
  localparam bit [5:0] F6_VWMACCSU = 6'b111111;

  // Fixed point: OPIVV / OPIVX / OPIVI, the averages in OPMVV / OPMVX
  localparam bit [5:0] F6_VSADD = 6'b100001;
  localparam bit [5:0] F6_VSSUBU = 6'b100010;
  localparam bit [5:0] F6_VSSUB = 6'b100011;
  localparam bit [5:0] F6_VSMUL = 6'b100111;
  localparam bit [5:0] F6_VSSRL = 6'b101010;
  localparam bit [5:0] F6_VSSRA = 6'b101011;
  localparam bit [5:0] F6_VNCLIPU = 6'b101110;
  localparam bit [5:0] F6_VNCLIP = 6'b101111;
  localparam bit [5:0] F6_VAADDU = 6'b001000;
  localparam bit [5:0] F6_VAADD = 6'b001001;
  localparam bit [5:0] F6_VASUBU = 6'b001010;
  localparam bit [5:0] F6_VASUB = 6'b001011;

  // Memory lumop / sumop
  localparam bit [4:0] LUMOP_UNIT = 5'b00000;
  localparam bit [4:0] LUMOP_WHOLE = 5'b01000;
  localparam bit [4:0] LUMOP_MASK = 5'b01011;
  localparam bit [4:0] LUMOP_FF = 5'b10000;

  // Register numbers used in encodings: a0 base or AVL, a1 stride or vtype
  localparam bit [4:0] X_A0 = 5'd10;
  localparam bit [4:0] X_A1 = 5'd11;
  localparam bit [4:0] X_T0 = 5'd5;

  function automatic prog_item_t vec_item(bit [31:0] insn, bit [63:0] rs1, bit [63:0] rs2,
                                          string text);
    /*verilator no_inline_task*/
    prog_item_t item;
    item.kind = IT_VEC;
    item.insn = insn;
    item.rs1 = rs1;
    item.rs2 = rs2;
    item.frm = 3'd0;
    item.text = text;
    return item;
  endfunction

  function automatic prog_item_t ctl_item(item_kind_e kind);
    prog_item_t item;
    item.kind = kind;
    item.text = kind.name();
    return item;
  endfunction

  function automatic prog_item_t unmap_item(bit [63:0] addr);
    /*verilator no_inline_task*/
    prog_item_t item;
    item.kind = IT_UNMAP;
    item.addr = addr;
    item.text = $sformatf("unmap page %h", addr);
    return item;
  endfunction

  function automatic prog_item_t scalar_item(item_kind_e kind, bit [63:0] addr, int size,
                                             bit [63:0] data = '0);
    /*verilator no_inline_task*/
    prog_item_t item;
    item.kind = kind;
    item.addr = addr;
    item.size = size;
    item.data = data;
    item.text = $sformatf("%s %0d bytes at %h", kind == IT_SCALAR_LD ? "scalar load" :
                          "scalar store", size, addr);
    return item;
  endfunction

  // ------------------------------------------------------------------
  // Encoders

  function automatic bit [10:0] vtypei(int sew, int lmul_code, bit ta = 1'b0, bit ma = 1'b0);
    bit [2:0] vsew;
    case (sew)
      8: vsew = 3'd0;
      16: vsew = 3'd1;
      32: vsew = 3'd2;
      default: vsew = 3'd3;
    endcase
    return {3'b000, ma, ta, vsew, 3'(lmul_code)};
  endfunction

  // LMUL code from eighths: 1 -> mf8 ... 64 -> m8
  function automatic int lmul_code(int eighths);
    /*verilator no_inline_task*/
    case (eighths)
      1: return 5;
      2: return 6;
      4: return 7;
      8: return 0;
      16: return 1;
      32: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic string lmul_name(int code);
    /*verilator no_inline_task*/
    case (code)
      5: return "mf8";
      6: return "mf4";
      7: return "mf2";
      0: return "m1";
      1: return "m2";
      2: return "m4";
      3: return "m8";
      default: return $sformatf("lmul%0d", code);
    endcase
  endfunction

  function automatic prog_item_t vsetvli(bit [4:0] rd, bit [4:0] rs1, bit [63:0] avl,
                                         bit [10:0] vtype_imm);
    /*verilator no_inline_task*/
    bit [31:0] insn = {1'b0, vtype_imm, rs1, 3'b111, rd, OP_V};
    return vec_item(insn, avl, '0, $sformatf("vsetvli x%0d, x%0d(=%0d), e%0d, %s, %s, %s", rd,
                    rs1, avl, 8 << vtype_imm[5:3], lmul_name(vtype_imm[2:0]),
                    vtype_imm[6] ? "ta" : "tu", vtype_imm[7] ? "ma" : "mu"));
  endfunction

  // The common form: AVL in a0, new vl to t0
  function automatic prog_item_t vset(int avl, int sew, int lmul_code, bit ta = 1'b0,
                                      bit ma = 1'b0);
    return vsetvli(X_T0, X_A0, 64'(avl), vtypei(sew, lmul_code, ta, ma));
  endfunction

  function automatic prog_item_t vsetivli(bit [4:0] rd, bit [4:0] uimm, bit [9:0] vtype_imm);
    /*verilator no_inline_task*/
    bit [31:0] insn = {2'b11, vtype_imm, uimm, 3'b111, rd, OP_V};
    return vec_item(insn, '0, '0, $sformatf("vsetivli x%0d, %0d, vtype %h", rd, uimm,
                                               vtype_imm));
  endfunction

  function automatic prog_item_t vsetvl(bit [4:0] rd, bit [4:0] rs1, bit [63:0] avl,
                                        bit [63:0] vtype_value);
    /*verilator no_inline_task*/
    bit [31:0] insn = {7'b1000000, X_A1, rs1, 3'b111, rd, OP_V};
    return vec_item(insn, avl, vtype_value, $sformatf("vsetvl x%0d, x%0d(=%0d), vtype %h", rd,
                                                       rs1, avl, vtype_value));
  endfunction

  function automatic bit [31:0] opv(bit [5:0] funct6, bit vm, int vs2, bit [4:0] field1,
                                    bit [2:0] funct3, int vd);
    /*verilator no_inline_task*/
    return {funct6, vm, 5'(vs2), field1, funct3, 5'(vd), OP_V};
  endfunction

  function automatic string mask_text(bit vm);
    /*verilator no_inline_task*/
    return vm ? "" : ", v0.t";
  endfunction

  function automatic prog_item_t op_vv(string name, bit [5:0] funct6, int vd, int vs2, int vs1,
                                       bit vm = 1'b1, bit [2:0] funct3 = F3_IVV);
    /*verilator no_inline_task*/
    return vec_item(opv(funct6, vm, vs2, 5'(vs1), funct3, vd), '0, '0,
                    $sformatf("%s.vv v%0d, v%0d, v%0d%s", name, vd, vs2, vs1, mask_text(vm)));
  endfunction

  function automatic prog_item_t op_vx(string name, bit [5:0] funct6, int vd, int vs2,
                                       bit [63:0] x, bit vm = 1'b1, bit [2:0] funct3 = F3_IVX);
    /*verilator no_inline_task*/
    return vec_item(opv(funct6, vm, vs2, X_A0, funct3, vd), x, '0,
                    $sformatf("%s.vx v%0d, v%0d, x10(=%h)%s", name, vd, vs2, x, mask_text(vm)));
  endfunction

  function automatic prog_item_t op_vi(string name, bit [5:0] funct6, int vd, int vs2,
                                       bit [4:0] imm, bit vm = 1'b1);
    /*verilator no_inline_task*/
    return vec_item(opv(funct6, vm, vs2, imm, F3_IVI, vd), '0, '0,
                    $sformatf("%s.vi v%0d, v%0d, %0d%s", name, vd, vs2, $signed(imm),
                              mask_text(vm)));
  endfunction

  // vmerge / vmv.v.* share funct6 010111: vm=1 with vs2=0 is vmv
  function automatic prog_item_t vmv_vi(int vd, bit [4:0] imm);
    /*verilator no_inline_task*/
    return vec_item(opv(F6_VMERGE, 1'b1, 0, imm, F3_IVI, vd), '0, '0,
                    $sformatf("vmv.v.i v%0d, %0d", vd, $signed(imm)));
  endfunction

  function automatic prog_item_t vmv_vx(int vd, bit [63:0] x);
    /*verilator no_inline_task*/
    return vec_item(opv(F6_VMERGE, 1'b1, 0, X_A0, F3_IVX, vd), x, '0,
                    $sformatf("vmv.v.x v%0d, x10(=%h)", vd, x));
  endfunction

  function automatic prog_item_t vmv_vv(int vd, int vs1);
    /*verilator no_inline_task*/
    return vec_item(opv(F6_VMERGE, 1'b1, 0, 5'(vs1), F3_IVV, vd), '0, '0,
                    $sformatf("vmv.v.v v%0d, v%0d", vd, vs1));
  endfunction

  // vmv<nr>r.v v<vd>, v<vs2>
  function automatic prog_item_t vmvnr(int vd, int vs2, int nr);
    /*verilator no_inline_task*/
    return vec_item(opv(F6_VMVNR, 1'b1, vs2, 5'(nr - 1), F3_IVI, vd), '0, '0,
                    $sformatf("vmv%0dr.v v%0d, v%0d", nr, vd, vs2));
  endfunction

  // vzext/vsext.vf<div>
  function automatic prog_item_t vext(bit sign, int div, int vd, int vs2, bit vm = 1'b1);
    /*verilator no_inline_task*/
    bit [4:0] code;
    case (div)
      8: code = 5'b00010;
      4: code = 5'b00100;
      default: code = 5'b00110;
    endcase
    code[0] = sign;
    return vec_item(opv(F6_VXUNARY0, vm, vs2, code, F3_MVV, vd), '0, '0,
                    $sformatf("v%sext.vf%0d v%0d, v%0d%s", sign ? "s" : "z", div, vd, vs2,
                              mask_text(vm)));
  endfunction

  function automatic bit [2:0] width_code(int eew);
    /*verilator no_inline_task*/
    case (eew)
      8: return 3'd0;
      16: return 3'd5;
      32: return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  function automatic prog_item_t vload(int eew, int vd, bit [63:0] base, bit vm = 1'b1,
                                       bit [4:0] lumop = LUMOP_UNIT, int nf = 0);
    /*verilator no_inline_task*/
    bit [31:0] insn = {3'(nf), 1'b0, 2'b00, vm, lumop, X_A0, width_code(eew), 5'(vd),
                       OP_LOAD_FP};
    string name;
    case (lumop)
      LUMOP_WHOLE: name = $sformatf("vl%0dre%0d.v", nf + 1, eew);
      LUMOP_MASK: name = "vlm.v";
      LUMOP_FF: name = $sformatf("vle%0dff.v", eew);
      default: name = $sformatf("vle%0d.v", eew);
    endcase
    return vec_item(insn, base, '0, $sformatf("%s v%0d, (x10=%h)%s", name, vd, base,
                                               mask_text(vm)));
  endfunction

  function automatic prog_item_t vstore(int eew, int vs3, bit [63:0] base, bit vm = 1'b1,
                                        bit [4:0] sumop = LUMOP_UNIT, int nf = 0);
    /*verilator no_inline_task*/
    bit [31:0] insn = {3'(nf), 1'b0, 2'b00, vm, sumop, X_A0, width_code(eew), 5'(vs3),
                       OP_STORE_FP};
    string name;
    case (sumop)
      LUMOP_WHOLE: name = $sformatf("vs%0dr.v", nf + 1);
      LUMOP_MASK: name = "vsm.v";
      default: name = $sformatf("vse%0d.v", eew);
    endcase
    return vec_item(insn, base, '0, $sformatf("%s v%0d, (x10=%h)%s", name, vs3, base,
                                               mask_text(vm)));
  endfunction

  function automatic prog_item_t vlm(int vd, bit [63:0] base);
    /*verilator no_inline_task*/
    return vload(8, vd, base, 1'b1, LUMOP_MASK);
  endfunction

  function automatic prog_item_t vsm(int vs3, bit [63:0] base);
    /*verilator no_inline_task*/
    return vstore(8, vs3, base, 1'b1, LUMOP_MASK);
  endfunction

  function automatic prog_item_t vl_whole(int nregs, int eew, int vd, bit [63:0] base);
    /*verilator no_inline_task*/
    return vload(eew, vd, base, 1'b1, LUMOP_WHOLE, nregs - 1);
  endfunction

  function automatic prog_item_t vs_whole(int nregs, int vs3, bit [63:0] base);
    /*verilator no_inline_task*/
    return vstore(8, vs3, base, 1'b1, LUMOP_WHOLE, nregs - 1);
  endfunction

  function automatic string csr_name(bit [11:0] csr);
    /*verilator no_inline_task*/
    case (csr)
      CSR_VSTART: return "vstart";
      CSR_VXSAT: return "vxsat";
      CSR_VXRM: return "vxrm";
      CSR_VCSR: return "vcsr";
      CSR_VL: return "vl";
      CSR_VTYPE: return "vtype";
      CSR_VLENB: return "vlenb";
      default: return $sformatf("csr%03h", csr);
    endcase
  endfunction

  // funct3: 1 csrrw, 2 csrrs, 3 csrrc, 5..7 the immediate forms
  function automatic prog_item_t csr_op(bit [2:0] funct3, bit [4:0] rd, bit [11:0] csr,
                                        bit [4:0] rs1_or_imm, bit [63:0] rs1_value = '0);
    /*verilator no_inline_task*/
    string names[8] = '{"?", "csrrw", "csrrs", "csrrc", "?", "csrrwi", "csrrsi", "csrrci"};
    bit [31:0] insn = {csr, rs1_or_imm, funct3, rd, OP_SYSTEM};
    return vec_item(insn, rs1_value, '0, funct3[2] ?
                    $sformatf("%s x%0d, %s, %0d", names[funct3], rd, csr_name(csr), rs1_or_imm) :
                    $sformatf("%s x%0d, %s, x%0d(=%h)", names[funct3], rd, csr_name(csr),
                              rs1_or_imm, rs1_value));
  endfunction

  function automatic prog_item_t csrr(bit [11:0] csr);
    /*verilator no_inline_task*/
    return csr_op(3'd2, X_T0, csr, 5'd0);
  endfunction

  function automatic prog_item_t csrwi(bit [11:0] csr, bit [4:0] imm);
    /*verilator no_inline_task*/
    return csr_op(3'd5, 5'd0, csr, imm);
  endfunction

  function automatic prog_item_t csrw(bit [11:0] csr, bit [63:0] value);
    /*verilator no_inline_task*/
    return csr_op(3'd1, 5'd0, csr, X_A0, value);
  endfunction

  // ------------------------------------------------------------------
  // Memory map used by every test. Virtual and physical addresses differ,
  // so a missing translation shows up as a data mismatch.

  localparam bit [63:0] VA_DATA = 64'h0000_0000_1000_0000;
  localparam bit [47:0] PA_DATA = 48'h0000_8000_0000;
  localparam int DATA_PAGES = 32;
  localparam bit [63:0] VA_INIT = 64'h0000_0000_2000_0000;
  localparam bit [47:0] PA_INIT = 48'h0000_8100_0000;
  localparam bit [63:0] VA_DUMP = 64'h0000_0000_3000_0000;
  localparam bit [47:0] PA_DUMP = 48'h0000_8200_0000;
  localparam bit [63:0] VA_HUGE = 64'h0000_0000_4000_0000;
  localparam bit [47:0] PA_HUGE = 48'h0000_9000_0000;
  localparam bit [63:0] VA_ALIAS = 64'h0000_0000_5000_0000;
  localparam bit [63:0] VA_HOLE = 64'h0000_0000_6000_0000;
  localparam int HUGE_BYTES = 1 << 21;

  // ------------------------------------------------------------------
  // Environment shared by the models, the checkers and the tests

  class tb_env;
    mvu_ref    model;
    tb_rand    rng;
    int unsigned seed;
    string     test_name;

    // Physical memory behind the AXI slave
    byte unsigned mem[bit [PADDR_W-1:0]];

    // Program run by the core model
    prog_item_t prog[$];
    int        pc;
    bit        failed;
    longint    cycle;
    longint    last_progress;
    int        watchdog_cycles = 20000;

    // Bus and TLB traffic count as progress for the watchdog, so a run in
    // which kills keep flushing the same instructions would never stop. It
    // fails once no instruction has responded for this many cycles.
    int        response_limit = 200000;

    // Core knobs
    int        issue_gap_pct = 20;
    int        resp_stall_pct = 20;
    int        irq_per_10k = 0;
    int        kill_same_cycle_pct = 30;
    trap_policy_e trap_policy = TRAP_SKIP_CLEAR;
    bit        check_after_kill;
    bit        issue_at_release;
    longint    kill_at_cycle = -1;
    int        kill_after_index = -1;
    int        kill_after_delay;
    int        kill_after_fault = -1;

    // Cycles from a trap response to the core's kill, 0 for the same cycle.
    // The next traps take theirs from trap_kill_next and then from
    // trap_kill_after, and below 0 the core draws one from 0 to 4.
    int        trap_kill_after = -1;
    int        trap_kill_next[$];

    // Program item the core presents from the cycle after its next kill_i
    // and keeps up until accepted; the instructions that kill flushes are
    // dropped, as when a handler does not return
    int        offer_after_kill = -1;
    longint    offer_accepted_cycle = -1;
    longint    last_kill_done_cycle = -1;
    bit [VPN_W-1:0] fix_vpn[$];
    ref_page_t fix_page[$];

    // TLB knobs
    int        tlb_lat_min = 1;
    int        tlb_lat_max = 6;
    int        tlb_ready_pct = 80;
    int        tlb_slow_extra[bit [VPN_W-1:0]];

    // AXI knobs
    int        mem_lat_min = 20;
    int        mem_lat_max = 200;
    int        ar_ready_pct = 80;
    int        aw_ready_pct = 80;
    int        w_ready_pct = 80;
    int        r_gap_pct = 15;
    int        b_gap_pct = 15;
    int        r_err_pct = 0;
    int        b_err_pct = 0;
    int        bus_clear_pct = 5;

    // CSRs read back at the end
    bit [11:0] csr_list[7] = '{CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR, CSR_VL, CSR_VTYPE,
                               CSR_VLENB};

    // Observations
    longint    fault_rsp_cycle = -1;
    longint    last_fault_cycle = -1;
    longint    last_resp_cycle = -1;
    longint    trap_resp_cycle = -1;
    longint    trap_prev_resp_cycle = -1;
    longint    resp_cycle[int];
    bit        done;
    int        responses;
    int        traps;
    int        illegal_traps;
    int        kills;
    int        flushed;
    int        tlb_faults;
    int        bus_errors;
    int        resets;
    longint    r_beats;
    longint    w_beats;
    longint    r_first = -1;
    longint    r_last = -1;
    longint    w_first = -1;
    longint    w_last = -1;
    bit        measure;

    // Spike replay: effects per program item and the final registers
    spike_effect_t spike_effects[int][$];
    bit [VLEN-1:0] spike_vreg[32];

    function new(int unsigned seed_value, string name);
      seed = seed_value;
      test_name = name;
      rng = new(64'(seed_value) * 64'd1_000_003 + 64'd17);
      model = new();
    endfunction

    function int next_trap_kill();
      return trap_kill_next.size() > 0 ? trap_kill_next[0] : trap_kill_after;
    endfunction

    function void progress();
      last_progress = cycle;
    endfunction

    function void fail(string reason);
      if (!failed) begin
        failed = 1'b1;
        $display("responses %0d cycles %0d", responses, cycle);
        $display("TEST FAILED: %s (test %s, seed %0d, cycle %0d)", reason, test_name, seed,
                 cycle);
        $fatal(1, "%s", reason);
      end
    endfunction

    function void note(string text);
      $display("[%0d] %s", cycle, text);
    endfunction

    // Map a page in the model; the TLB model answers from the same table
    function void map(bit [63:0] vaddr, bit [47:0] paddr, bit huge = 1'b0,
                      tlb_status_e status = TLB_OK);
      model.map_page(vaddr, paddr, huge, status);
    endfunction

    function void unmap(bit [63:0] vaddr);
      model.pages.delete(vaddr[63:PAGE_OFFSET_W]);
    endfunction

    // Write a byte to both memories
    function void poke(bit [47:0] paddr, byte unsigned value);
      mem[paddr] = value;
      model.mem[paddr] = value;
    endfunction

    function void fill_random(bit [47:0] paddr, int bytes);
      for (int k = 0; k < bytes; k += 4) begin
        bit [31:0] word = rng.next();
        for (int b = 0; b < 4 && k + b < bytes; b++) poke(paddr + 48'(k + b), word[8*b+:8]);
      end
    endfunction

    function byte unsigned peek(bit [47:0] paddr);
      return mem.exists(paddr) ? mem[paddr] : 8'd0;
    endfunction

    function bit [47:0] phys(bit [63:0] vaddr);
      bit [47:0] paddr;
      tlb_status_e status;
      void'(model.translate(vaddr, 1'b0, paddr, status));
      return paddr;
    endfunction

    // Standard map: data pages, register init area, dump area, one 2 MiB
    // page and an unmapped hole behind the data pages
    function void standard_map();
      for (int p = 0; p < DATA_PAGES; p++)
        map(VA_DATA + 64'(p * 4096), PA_DATA + 48'(p * 4096));
      map(VA_INIT, PA_INIT);
      map(VA_DUMP, PA_DUMP);
      map(VA_HUGE, PA_HUGE, 1'b1);
      fill_random(PA_DATA, DATA_PAGES * 4096);
      fill_random(PA_INIT, 4096);
      fill_random(PA_HUGE, 16384);
      fill_random(PA_HUGE + 48'(HUGE_BYTES - 16384), 16384);
    endfunction

    function void add(prog_item_t item);
      prog.push_back(item);
    endfunction

    // Random contents in every vector register through whole-register loads
    function void add_register_init();
      for (int r = 0; r < 32; r += 8) add(vl_whole(8, 64, r, VA_INIT + 64'(r * 64)));
    endfunction

    // End state: every register to the dump area, every CSR read back. A
    // random stream can end on a vstart write, and the first whole-register
    // store would then skip its low bytes, so vstart is cleared first.
    function void add_final_dump();
      add(csrwi(CSR_VSTART, 5'd0));
      for (int r = 0; r < 32; r += 8) add(vs_whole(8, r, VA_DUMP + 64'(r * 64)));
      foreach (csr_list[k]) add(csrr(csr_list[k]));
      add(ctl_item(IT_CHECK));
    endfunction

    // Copied whole because Verilator cannot push into a queue held in an associative array
    function void add_effect(int index, spike_effect_t effect);
      spike_effect_t list[$];
      if (spike_effects.exists(index)) list = spike_effects[index];
      list.push_back(effect);
      spike_effects[index] = list;
    endfunction

    function bit [63:0] model_csr(int number);
      case (number)
        12'h008: return 64'(model.vstart);
        12'h009: return 64'(model.vxsat);
        12'h00a: return 64'(model.vxrm);
        12'h00f: return {61'd0, model.vxrm, model.vxsat};
        12'hc20: return 64'(model.vl);
        12'hc21: return model.vtype;
        default: return 64'(VLENB);
      endcase
    endfunction

    // After the model has stepped a replayed instruction, its state must
    // show what Spike logged for it
    function void after_step(int index, ref_resp_t expected);
      string where;
      spike_effect_t list[$];
      if (!spike_effects.exists(index)) return;
      list = spike_effects[index];
      where = $sformatf("Spike replay item %0d (%s)", index, prog[index].text);
      if (expected.trap) begin
        fail($sformatf("%s: model traps with cause %0d, Spike retired it", where,
                       expected.cause));
        return;
      end
      foreach (list[k]) begin
        spike_effect_t effect = list[k];
        case (effect.kind)
          "V": if (model.vreg[effect.number] != effect.value)
            fail($sformatf("%s: v%0d model %h Spike %h", where, effect.number,
                           model.vreg[effect.number], effect.value));
          "C": if (model_csr(effect.number) != effect.value[63:0])
            fail($sformatf("%s: CSR %03h model %h Spike %h", where, effect.number,
                           model_csr(effect.number), effect.value[63:0]));
          "X": if (expected.scalar != effect.value[63:0])
            fail($sformatf("%s: scalar result model %h Spike %h", where, expected.scalar,
                           effect.value[63:0]));
          "W": begin
            bit [63:0] seen = '0;
            for (int b = 0; b < effect.size; b++)
              seen[8*b+:8] = model.mem.exists(effect.addr[47:0] + 48'(b)) ?
                             model.mem[effect.addr[47:0] + 48'(b)] : 8'd0;
            if (seen != effect.value[63:0])
              fail($sformatf("%s: memory %h model %h Spike %h", where, effect.addr, seen,
                             effect.value[63:0]));
          end
          default: ;
        endcase
      end
    endfunction

    // Compare the whole memory and the register dump with the model
    function int compare_state(string where);
      int mismatches = 0;
      bit [47:0] address;
      for (int r = 0; r < 32; r++) begin
        bit [VLEN-1:0] seen;
        for (int b = 0; b < VLENB; b++) seen[8*b+:8] = peek(PA_DUMP + 48'(r * VLENB + b));
        if (seen != model.vreg[r]) begin
          if (mismatches < 8)
            $display("%s: v%0d expected %h seen %h", where, r, model.vreg[r], seen);
          mismatches++;
        end
      end
      if (mem.first(address)) do begin
        byte unsigned expected = model.mem.exists(address) ? model.mem[address] : 8'd0;
        if (mem[address] != expected) begin
          if (mismatches < 16)
            $display("%s: memory %h expected %h seen %h", where, address, expected,
                     mem[address]);
          mismatches++;
        end
      end while (mem.next(address));
      if (model.mem.first(address)) do begin
        if (!mem.exists(address) && model.mem[address] != 0) begin
          if (mismatches < 16)
            $display("%s: memory %h expected %h seen 00", where, address, model.mem[address]);
          mismatches++;
        end
      end while (model.mem.next(address));
      return mismatches;
    endfunction
  endclass

  tb_env env;

endpackage
