// Element-level reference model of the integer multiply and divide instructions
package imul_ref_pkg;
  import mvu_pkg::*;

  localparam int VrfBytes = NUM_VREGS * VLENB;
  localparam int VrfBits = VrfBytes * 8;

  typedef logic signed [129:0] wide_t;

  // One instruction as the program sees it; lmul_log is log2 of LMUL
  typedef struct {
    imul_op_e        op;
    int              sew;
    int              lmul_log;
    int              vl;
    bit              vm;
    bit              scalar_form;
    longint unsigned scalar;
    int              vd;
    int              vs1;
    int              vs2;
    vxrm_e           vxrm;
  } insn_t;

  function automatic bit is_widening(imul_op_e op);
    return op inside {IMUL_WMULU, IMUL_WMUL, IMUL_WMULSU, IMUL_WMACCU, IMUL_WMACC, IMUL_WMACCSU,
        IMUL_WMACCUS};
  endfunction

  function automatic bit reads_vd(imul_op_e op);
    return op inside {IMUL_MACC, IMUL_NMSAC, IMUL_MADD, IMUL_NMSUB, IMUL_WMACCU, IMUL_WMACC,
        IMUL_WMACCSU, IMUL_WMACCUS};
  endfunction

  function automatic int dst_eew(insn_t in);
    return is_widening(in.op) ? 2 * in.sew : in.sew;
  endfunction

  function automatic longint unsigned trunc(longint unsigned value, int bits);
    if (bits >= 64) return value;
    return value & ((64'd1 << bits) - 1);
  endfunction

  function automatic longint signed sext(longint unsigned value, int bits);
    if (bits >= 64) return longint'(value);
    return longint'(value << (64 - bits)) >>> (64 - bits);
  endfunction

  function automatic wide_t as_unsigned(longint unsigned value, int bits);
    return wide_t'(trunc(value, bits));
  endfunction

  function automatic wide_t as_signed(longint unsigned value, int bits);
    wide_t result;
    result = as_unsigned(value, bits);
    if (result[bits-1]) result = result - (wide_t'(1) <<< bits);
    return result;
  endfunction

  // Rounding increment after shifting v right by d (RISC-V V specification,
  // section 3.8)
  function automatic bit round_increment(wide_t v, int d, vxrm_e vxrm);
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

  class imul_ref_model;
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

    function void put(int vreg, int index, int bits, wide_t value);
      int first = vreg * VLENB + index * (bits / 8);
      for (int k = 0; k < bits / 8; k++) begin
        vrf[first+k] = byte'(value >> (8 * k));
        for (int b = 0; b < 8; b++) touched[8*(first+k)+b] = 1'b1;
      end
    endfunction

    function bit mask_bit(int index);
      return source[index/8][index%8];
    endfunction

    // vdiv and vrem, with the results for division by zero and overflow
    // (RISC-V V specification, section 11.11)
    function wide_t divide(longint unsigned dividend, longint unsigned divisor, int s,
                           bit is_signed, bit remainder);
      wide_t x;
      wide_t y;
      wide_t q;
      wide_t r;
      x = is_signed ? as_signed(dividend, s) : as_unsigned(dividend, s);
      y = is_signed ? as_signed(divisor, s) : as_unsigned(divisor, s);
      if (y == 0) return remainder ? x : -1;
      if (is_signed && y == -1 && x == -(wide_t'(1) <<< (s - 1))) return remainder ? 0 : x;
      q = x / y;
      r = x - q * y;
      return remainder ? r : q;
    endfunction

    function void execute(insn_t in);
      int s = in.sew;
      int d = dst_eew(in);
      source = vrf;
      vxsat  = 1'b0;
      foreach (touched[i]) touched[i] = 1'b0;

      for (int i = 0; i < in.vl; i++) begin
        longint unsigned a;
        longint unsigned b;
        longint unsigned c;
        wide_t product;
        wide_t rounded;
        wide_t top;

        if (!in.vm && !mask_bit(i)) continue;

        a = in.scalar_form ? in.scalar : element(in.vs1, i, s);
        b = element(in.vs2, i, s);
        c = element(in.vd, i, d);

        unique case (in.op)
          IMUL_MUL: put(in.vd, i, s, as_unsigned(b, s) * as_unsigned(a, s));
          IMUL_MULH: put(in.vd, i, s, (as_signed(b, s) * as_signed(a, s)) >>> s);
          IMUL_MULHU: put(in.vd, i, s, (as_unsigned(b, s) * as_unsigned(a, s)) >>> s);
          IMUL_MULHSU: put(in.vd, i, s, (as_signed(b, s) * as_unsigned(a, s)) >>> s);
          IMUL_MACC: put(in.vd, i, s, as_unsigned(a, s) * as_unsigned(b, s) + as_unsigned(c, s));
          IMUL_NMSAC: put(in.vd, i, s, as_unsigned(c, s) - as_unsigned(a, s) * as_unsigned(b, s));
          IMUL_MADD: put(in.vd, i, s, as_unsigned(a, s) * as_unsigned(c, s) + as_unsigned(b, s));
          IMUL_NMSUB: put(in.vd, i, s, as_unsigned(b, s) - as_unsigned(a, s) * as_unsigned(c, s));
          IMUL_WMULU: put(in.vd, i, d, as_unsigned(b, s) * as_unsigned(a, s));
          IMUL_WMUL: put(in.vd, i, d, as_signed(b, s) * as_signed(a, s));
          IMUL_WMULSU: put(in.vd, i, d, as_signed(b, s) * as_unsigned(a, s));
          IMUL_WMACCU: put(in.vd, i, d, as_unsigned(a, s) * as_unsigned(b, s) + as_unsigned(c, d));
          IMUL_WMACC: put(in.vd, i, d, as_signed(a, s) * as_signed(b, s) + as_unsigned(c, d));
          IMUL_WMACCSU: put(in.vd, i, d, as_signed(a, s) * as_unsigned(b, s) + as_unsigned(c, d));
          IMUL_WMACCUS: put(in.vd, i, d, as_unsigned(a, s) * as_signed(b, s) + as_unsigned(c, d));
          IMUL_DIVU: put(in.vd, i, s, divide(b, a, s, 1'b0, 1'b0));
          IMUL_DIV: put(in.vd, i, s, divide(b, a, s, 1'b1, 1'b0));
          IMUL_REMU: put(in.vd, i, s, divide(b, a, s, 1'b0, 1'b1));
          IMUL_REM: put(in.vd, i, s, divide(b, a, s, 1'b1, 1'b1));
          IMUL_SMUL: begin
            product = as_signed(b, s) * as_signed(a, s);
            rounded = (product >>> (s - 1)) + wide_t'(round_increment(product, s - 1, in.vxrm));
            top = (wide_t'(1) <<< (s - 1)) - 1;
            if (rounded > top) begin
              rounded = top;
              vxsat   = 1'b1;
            end else if (rounded < -top - 1) begin
              rounded = -top - 1;
              vxsat   = 1'b1;
            end
            put(in.vd, i, s, rounded);
          end
          default: ;
        endcase
      end
    endfunction
  endclass

endpackage
