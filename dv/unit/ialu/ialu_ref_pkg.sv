// Element-level reference model of the integer ALU instructions
package ialu_ref_pkg;
  import mvu_pkg::*;

  localparam int VrfBytes = NUM_VREGS * VLENB;
  localparam int VrfBits = VrfBytes * 8;

  // One instruction as the program sees it. Widths are in bits, lmul_log is
  // log2 of LMUL (-3 for 1/8) and ext_log is log2 of the vzext/vsext factor.
  typedef struct {
    ialu_op_e        op;
    int              sew;
    int              lmul_log;
    int              vl;
    int              vstart;
    bit              vm;
    bit              scalar_form;
    longint unsigned scalar;
    int              vd;
    int              vs1;
    int              vs2;
    int              ext_log;
    bit              wide_b;
    int              nr;
    vxrm_e           vxrm;
  } insn_t;

  function automatic bit is_widening(ialu_op_e op);
    return op inside {IALU_WADDU, IALU_WADD, IALU_WSUBU, IALU_WSUB};
  endfunction

  function automatic bit is_narrowing(ialu_op_e op);
    return op inside {IALU_NSRL, IALU_NSRA, IALU_NCLIPU, IALU_NCLIP};
  endfunction

  function automatic bit is_fixed_point(ialu_op_e op);
    return op inside {[IALU_SADDU : IALU_NCLIP]};
  endfunction

  function automatic bit is_extension(ialu_op_e op);
    return op inside {IALU_ZEXT, IALU_SEXT};
  endfunction

  function automatic bit writes_mask(ialu_op_e op);
    return op inside {IALU_MSEQ, IALU_MSNE, IALU_MSLTU, IALU_MSLT, IALU_MSLEU, IALU_MSLE,
        IALU_MSGTU, IALU_MSGT, IALU_MADC, IALU_MSBC};
  endfunction

  // v0 is an operand here, never an element mask
  function automatic bit v0_is_data(ialu_op_e op);
    return op inside {IALU_MERGE, IALU_ADC, IALU_SBC, IALU_MADC, IALU_MSBC};
  endfunction

  function automatic bit has_vs1(insn_t in);
    return !in.scalar_form && !is_extension(in.op) && in.op != IALU_MVNR;
  endfunction

  function automatic bit has_vs2(insn_t in);
    return in.op != IALU_MV;
  endfunction

  // Element widths of destination (1 for a mask), vs1 and vs2
  function automatic int dst_eew(insn_t in);
    if (writes_mask(in.op)) return 1;
    if (is_widening(in.op)) return 2 * in.sew;
    return in.sew;
  endfunction

  function automatic int vs2_eew(insn_t in);
    if (is_widening(in.op)) return in.wide_b ? 2 * in.sew : in.sew;
    if (is_narrowing(in.op)) return 2 * in.sew;
    if (is_extension(in.op)) return in.sew >> in.ext_log;
    return in.sew;
  endfunction

  function automatic longint unsigned trunc(longint unsigned value, int bits);
    if (bits >= 64) return value;
    return value & ((64'd1 << bits) - 1);
  endfunction

  function automatic longint signed sext(longint unsigned value, int bits);
    if (bits >= 64) return longint'(value);
    return longint'(value << (64 - bits)) >>> (64 - bits);
  endfunction

  // Fixed-point rounding (RISC-V V specification, section 3.8): the increment
  // added after shifting v right by d bits
  function automatic bit round_increment(logic [127:0] v, int d, vxrm_e vxrm);
    bit round_bit;
    bit below;
    bit kept;
    if (d == 0) return 1'b0;
    round_bit = v[d-1];
    below = 1'b0;
    for (int i = 0; i < d - 1; i++) below |= v[i];
    kept = v[d];
    unique case (vxrm)
      VXRM_RNU: return round_bit;
      VXRM_RNE: return round_bit && (below || kept);
      VXRM_RDN: return 1'b0;
      default:  return !kept && (round_bit || below);
    endcase
  endfunction

  function automatic logic [127:0] roundoff_unsigned(logic [127:0] v, int d, vxrm_e vxrm);
    return (v >> d) + 128'(round_increment(v, d, vxrm));
  endfunction

  function automatic logic signed [127:0] roundoff_signed(logic signed [127:0] v, int d,
                                                          vxrm_e vxrm);
    return (v >>> d) + $signed(128'(round_increment(v, d, vxrm)));
  endfunction

  function automatic logic signed [127:0] wide_unsigned(longint unsigned value, int bits);
    return 128'(trunc(value, bits));
  endfunction

  function automatic logic signed [127:0] wide_signed(longint unsigned value, int bits);
    return 128'(sext(value, bits));
  endfunction

  // Clamp to the range of an n-bit integer, noting saturation
  function automatic longint unsigned clamp_unsigned(logic signed [127:0] v, int n, ref bit sat);
    logic signed [127:0] top;
    top = (128'sd1 <<< n) - 1;
    if (v > top) begin
      sat = 1'b1;
      return 64'(top);
    end
    if (v < 0) begin
      sat = 1'b1;
      return 0;
    end
    return 64'(v);
  endfunction

  function automatic longint unsigned clamp_signed(logic signed [127:0] v, int n, ref bit sat);
    logic signed [127:0] top;
    logic signed [127:0] bottom;
    top = (128'sd1 <<< (n - 1)) - 1;
    bottom = -(128'sd1 <<< (n - 1));
    if (v > top) begin
      sat = 1'b1;
      return 64'(top);
    end
    if (v < bottom) begin
      sat = 1'b1;
      return 64'(bottom);
    end
    return 64'(v);
  endfunction

  class ialu_ref_model;
    byte unsigned vrf[VrfBytes];
    byte unsigned source[VrfBytes];
    bit touched[VrfBits];
    bit vxsat;

    function longint unsigned element(int vreg, int index, int bits);
      longint unsigned value = 0;
      int first = vreg * VLENB + index * (bits / 8);
      for (int k = 0; k < bits / 8; k++) begin
        value |= longint'(source[first+k]) << (8 * k);
      end
      return value;
    endfunction

    function void put(int vreg, int index, int bits, longint unsigned value);
      int first = vreg * VLENB + index * (bits / 8);
      for (int k = 0; k < bits / 8; k++) begin
        vrf[first+k] = byte'(value >> (8 * k));
        for (int b = 0; b < 8; b++) touched[8*(first+k)+b] = 1'b1;
      end
    endfunction

    function bit mask_bit(int index);
      return source[index/8][index%8];
    endfunction

    function void put_mask(int vreg, int index, bit value);
      int position = vreg * VLENB * 8 + index;
      vrf[position/8][position%8] = value;
      touched[position] = 1'b1;
    endfunction

    function void execute(insn_t in);
      int s = in.sew;
      source = vrf;
      vxsat  = 1'b0;
      foreach (touched[i]) touched[i] = 1'b0;

      // Whole-register move copies bytes from vstart on
      if (in.op == IALU_MVNR) begin
        for (int b = in.vstart * (s / 8); b < in.nr * VLENB; b++) begin
          vrf[in.vd*VLENB+b] = source[in.vs2*VLENB+b];
          for (int k = 0; k < 8; k++) touched[8*(in.vd*VLENB+b)+k] = 1'b1;
        end
        return;
      end

      for (int i = in.vstart; i < in.vl; i++) begin
        bit m = mask_bit(i);
        longint unsigned a;
        longint unsigned b;
        longint unsigned r;
        bit flag;

        if (!in.vm && !v0_is_data(in.op) && !m) continue;

        a = in.scalar_form ? in.scalar : (has_vs1(in) ? element(in.vs1, i, s) : 0);
        b = has_vs2(in) ? element(in.vs2, i, vs2_eew(in)) : 0;

        unique case (in.op)
          IALU_ADD: put(in.vd, i, s, b + a);
          IALU_SUB: put(in.vd, i, s, b - a);
          IALU_RSUB: put(in.vd, i, s, a - b);
          IALU_AND: put(in.vd, i, s, b & a);
          IALU_OR: put(in.vd, i, s, b | a);
          IALU_XOR: put(in.vd, i, s, b ^ a);
          IALU_SLL: put(in.vd, i, s, b << (a % s));
          IALU_SRL: put(in.vd, i, s, trunc(b, s) >> (a % s));
          IALU_SRA: put(in.vd, i, s, sext(b, s) >>> (a % s));
          IALU_MINU: put(in.vd, i, s, trunc(a, s) < trunc(b, s) ? a : b);
          IALU_MIN: put(in.vd, i, s, sext(a, s) < sext(b, s) ? a : b);
          IALU_MAXU: put(in.vd, i, s, trunc(a, s) > trunc(b, s) ? a : b);
          IALU_MAX: put(in.vd, i, s, sext(a, s) > sext(b, s) ? a : b);
          IALU_MSEQ: put_mask(in.vd, i, trunc(b, s) == trunc(a, s));
          IALU_MSNE: put_mask(in.vd, i, trunc(b, s) != trunc(a, s));
          IALU_MSLTU: put_mask(in.vd, i, trunc(b, s) < trunc(a, s));
          IALU_MSLT: put_mask(in.vd, i, sext(b, s) < sext(a, s));
          IALU_MSLEU: put_mask(in.vd, i, trunc(b, s) <= trunc(a, s));
          IALU_MSLE: put_mask(in.vd, i, sext(b, s) <= sext(a, s));
          IALU_MSGTU: put_mask(in.vd, i, trunc(b, s) > trunc(a, s));
          IALU_MSGT: put_mask(in.vd, i, sext(b, s) > sext(a, s));
          IALU_MERGE: put(in.vd, i, s, m ? a : b);
          IALU_MV: put(in.vd, i, s, a);
          IALU_ADC: put(in.vd, i, s, b + a + longint'(m));
          IALU_SBC: put(in.vd, i, s, b - a - longint'(m));
          IALU_MADC: begin
            logic [64:0] total;
            total = 65'(trunc(b, s)) + 65'(trunc(a, s)) + 65'(!in.vm && m);
            flag  = total[s];
            put_mask(in.vd, i, flag);
          end
          IALU_MSBC: begin
            logic [64:0] subtrahend;
            subtrahend = 65'(trunc(a, s)) + 65'(!in.vm && m);
            put_mask(in.vd, i, 65'(trunc(b, s)) < subtrahend);
          end
          IALU_WADDU: put(in.vd, i, 2 * s, trunc(b, vs2_eew(in)) + trunc(a, s));
          IALU_WSUBU: put(in.vd, i, 2 * s, trunc(b, vs2_eew(in)) - trunc(a, s));
          IALU_WADD: put(in.vd, i, 2 * s, sext(b, vs2_eew(in)) + sext(a, s));
          IALU_WSUB: put(in.vd, i, 2 * s, sext(b, vs2_eew(in)) - sext(a, s));
          IALU_ZEXT: put(in.vd, i, s, trunc(b, vs2_eew(in)));
          IALU_SEXT: put(in.vd, i, s, sext(b, vs2_eew(in)));
          IALU_NSRL: begin
            r = trunc(b, 2 * s) >> (a % (2 * s));
            put(in.vd, i, s, r);
          end
          IALU_NSRA: begin
            r = sext(b, 2 * s) >>> (a % (2 * s));
            put(in.vd, i, s, r);
          end
          IALU_SADDU:
          put(in.vd, i, s, clamp_unsigned(wide_unsigned(b, s) + wide_unsigned(a, s), s, vxsat));
          IALU_SSUBU:
          put(in.vd, i, s, clamp_unsigned(wide_unsigned(b, s) - wide_unsigned(a, s), s, vxsat));
          IALU_SADD:
          put(in.vd, i, s, clamp_signed(wide_signed(b, s) + wide_signed(a, s), s, vxsat));
          IALU_SSUB:
          put(in.vd, i, s, clamp_signed(wide_signed(b, s) - wide_signed(a, s), s, vxsat));
          IALU_AADDU:
          put(in.vd, i, s, 64'(roundoff_unsigned(
              wide_unsigned(b, s) + wide_unsigned(a, s), 1, in.vxrm)));
          IALU_ASUBU:
          put(in.vd, i, s, 64'(roundoff_unsigned(
              wide_unsigned(b, s) - wide_unsigned(a, s), 1, in.vxrm)));
          IALU_AADD:
          put(in.vd, i, s, 64'(roundoff_signed(wide_signed(b, s) + wide_signed(a, s), 1, in.vxrm)));
          IALU_ASUB:
          put(in.vd, i, s, 64'(roundoff_signed(wide_signed(b, s) - wide_signed(a, s), 1, in.vxrm)));
          IALU_SSRL:
          put(in.vd, i, s, 64'(roundoff_unsigned(wide_unsigned(b, s), int'(a % s), in.vxrm)));
          IALU_SSRA:
          put(in.vd, i, s, 64'(roundoff_signed(wide_signed(b, s), int'(a % s), in.vxrm)));
          IALU_NCLIPU:
          put(in.vd, i, s, clamp_unsigned(
              roundoff_unsigned(wide_unsigned(b, 2 * s), int'(a % (2 * s)), in.vxrm), s, vxsat));
          IALU_NCLIP:
          put(in.vd, i, s, clamp_signed(
              roundoff_signed(wide_signed(b, 2 * s), int'(a % (2 * s)), in.vxrm), s, vxsat));
          default: ;
        endcase
      end
    endfunction
  endclass

endpackage
