// Bit-accurate behavioural IEEE 754 arithmetic for the reference model
package mvu_ref_fp_pkg;
  // The larger functions carry no_inline_task. Verilator otherwise copies
  // them into every caller, and the model's FMA step alone grew to 27 MB of
  // C++ that could only be compiled at -O0.
  import mvu_pkg::fma_op_e;
  import mvu_pkg::fdiv_op_e;

  // Rounding modes as in frm, plus round to odd for vfncvt.rod
  localparam bit [2:0] RM_RNE = 3'd0;
  localparam bit [2:0] RM_RTZ = 3'd1;
  localparam bit [2:0] RM_RDN = 3'd2;
  localparam bit [2:0] RM_RUP = 3'd3;
  localparam bit [2:0] RM_RMM = 3'd4;
  localparam bit [2:0] RM_ODD = 3'd6;

  // fflags bits
  localparam bit [4:0] FLAG_NX = 5'b00001;
  localparam bit [4:0] FLAG_UF = 5'b00010;
  localparam bit [4:0] FLAG_OF = 5'b00100;
  localparam bit [4:0] FLAG_DZ = 5'b01000;
  localparam bit [4:0] FLAG_NV = 5'b10000;

  // Working width of significands. Sums are aligned in a frame that keeps
  // FRAME_BITS bits below the larger operand; anything lower is jammed into
  // the frame LSB, which sits well below every rounding position.
  localparam int unsigned WIDE = 256;
  localparam int unsigned WIDE_WORDS = WIDE / 64;
  localparam int unsigned FRAME_BITS = 200;
  localparam int unsigned DIV_W = 256;

  typedef bit [WIDE-1:0] wide_t;
  typedef bit [DIV_W-1:0] div_t;

  // A result in the low bits of value, flags as in fflags
  typedef struct packed {
    bit [63:0] value;
    bit [4:0]  flags;
  } fp_result_t;

  // value = sig * 2^exp for finite operands
  typedef struct {
    bit           sign;
    bit           zero;
    bit infinite;
    bit           nan;
    bit           snan;
    bit [63:0]    sig;
    int           exp;
  } fp_num_t;

  // Format geometry by total width (16, 32 or 64)
  function automatic int mant_bits(int width);
    case (width)
      16: return 10;
      32: return 23;
      default: return 52;
    endcase
  endfunction

  function automatic int exp_bits(int width);
    case (width)
      16: return 5;
      32: return 8;
      default: return 11;
    endcase
  endfunction

  function automatic int bias_of(int width);
    return (1 << (exp_bits(width) - 1)) - 1;
  endfunction

  function automatic bit [63:0] canonical_nan(int width);
    case (width)
      16: return 64'h7e00;
      32: return 64'h7fc0_0000;
      default: return 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  function automatic bit [63:0] pack(bit sign, int biased, bit [63:0] fraction, int width);
    int m = mant_bits(width);
    bit [63:0] bits;
    bits = (64'(sign) << (width - 1)) | (64'(biased) << m) | (fraction & ~(~64'd0 << m));
    return bits;
  endfunction

  function automatic bit [63:0] infinity(bit sign, int width);
    return pack(sign, (1 << exp_bits(width)) - 1, 64'd0, width);
  endfunction

  function automatic bit [63:0] max_finite(bit sign, int width);
    return pack(sign, (1 << exp_bits(width)) - 2, ~64'd0, width);
  endfunction

  function automatic bit [63:0] zero_of(bit sign, int width);
    return pack(sign, 0, 64'd0, width);
  endfunction

  function automatic fp_result_t result(bit [63:0] value, bit [4:0] flags);
    fp_result_t r;
    r.value = value;
    r.flags = flags;
    return r;
  endfunction

  function automatic fp_num_t unpack(bit [63:0] bits, int width);
    int m = mant_bits(width);
    int e = exp_bits(width);
    int biased = int'((bits >> m) & ~(~64'd0 << e));
    bit [63:0] fraction = bits & ~(~64'd0 << m);
    fp_num_t n;
    n.sign = bits[width-1];
    n.zero = biased == 0 && fraction == 0;
    n.infinite = biased == (1 << e) - 1 && fraction == 0;
    n.nan = biased == (1 << e) - 1 && fraction != 0;
    n.snan = n.nan && !fraction[m-1];
    if (biased == 0) begin
      n.sig = fraction;
      n.exp = 1 - bias_of(width) - m;
    end else begin
      n.sig = fraction | (64'd1 << m);
      n.exp = biased - bias_of(width) - m;
    end
    return n;
  endfunction

  // Bit index of the highest set bit, -1 for zero
  function automatic int msb_index(wide_t value);
    for (int w = WIDE_WORDS - 1; w >= 0; w--) begin
      bit [63:0] word = value[w*64+:64];
      if (word != 0) begin
        for (int b = 63; b >= 0; b--) if (word[b]) return w * 64 + b;
      end
    end
    return -1;
  endfunction

  // Drop the low shift bits of value; round_bit is the highest dropped bit
  // and rest the OR of the others and of sticky
  function automatic void split(wide_t value, int shift, bit sticky, output wide_t kept,
                                output bit round_bit, output bit rest);
    if (shift <= 0) begin
      kept = value << (-shift);
      round_bit = 1'b0;
      rest = sticky;
    end else if (shift > WIDE) begin
      kept = '0;
      round_bit = 1'b0;
      rest = sticky || value != 0;
    end else begin
      wide_t below = value & ~(~wide_t'(0) << (shift - 1));
      kept = value >> shift;
      round_bit = value[shift-1];
      rest = sticky || below != 0;
    end
  endfunction

  function automatic bit round_up(bit [2:0] rm, bit sign, bit lsb, bit round_bit, bit rest);
    case (rm)
      RM_RNE:  return round_bit && (rest || lsb);
      RM_RDN:  return (round_bit || rest) && sign;
      RM_RUP:  return (round_bit || rest) && !sign;
      RM_RMM:  return round_bit;
      default: return 1'b0;
    endcase
  endfunction

  // Round sign * (sig * 2^exp + a sticky amount below it) to the format.
  // Underflow is detected after rounding, as RISC-V requires.
  function automatic fp_result_t round_pack(bit sign, wide_t sig, int exp, bit sticky, int width,
                                            bit [2:0] rm);
    /*verilator no_inline_task*/
    int m = mant_bits(width);
    int emin = 1 - bias_of(width);
    int top = msb_index(sig);
    int value_exp;
    int lsb_exp;
    int biased;
    wide_t kept;
    wide_t hidden;
    bit round_bit;
    bit rest;
    bit inexact;
    bit tiny;
    bit [4:0] flags;

    if (top < 0) return result(zero_of(sign, width), 5'd0);

    value_exp = top + exp;
    lsb_exp = (value_exp > emin ? value_exp : emin) - m;
    hidden = wide_t'(1) << m;

    split(sig, lsb_exp - exp, sticky, kept, round_bit, rest);
    inexact = round_bit || rest;
    kept = kept + wide_t'(round_up(rm, sign, kept[0], round_bit, rest));
    if (rm == RM_ODD) kept[0] = kept[0] | inexact;
    if (kept == (hidden << 1)) begin
      kept = hidden;
      lsb_exp++;
    end

    // Tiny when the result rounded with unbounded exponent stays below 2^emin
    tiny = value_exp < emin - 1;
    if (value_exp == emin - 1) begin
      wide_t normal_kept;
      bit normal_round;
      bit normal_rest;
      split(sig, value_exp - m - exp, sticky, normal_kept, normal_round, normal_rest);
      normal_kept = normal_kept +
          wide_t'(round_up(rm, sign, normal_kept[0], normal_round, normal_rest));
      tiny = normal_kept != (hidden << 1);
    end

    biased = (kept >= hidden) ? lsb_exp + m + bias_of(width) : 0;
    if (biased >= (1 << exp_bits(width)) - 1) begin
      bit to_infinity;
      case (rm)
        RM_RNE, RM_RMM: to_infinity = 1'b1;
        RM_RDN: to_infinity = sign;
        RM_RUP: to_infinity = !sign;
        default: to_infinity = 1'b0;
      endcase
      return result(
          to_infinity ? infinity(sign, width) : max_finite(sign, width), FLAG_OF | FLAG_NX
      );
    end

    flags = 5'd0;
    if (inexact) flags |= FLAG_NX;
    if (inexact && tiny) flags |= FLAG_UF;
    return result(pack(sign, biased, kept[63:0], width), flags);
  endfunction

  function automatic fp_result_t nan_result(bit invalid, int width);
    return result(canonical_nan(width), invalid ? FLAG_NV : 5'd0);
  endfunction

  function automatic wide_t align(wide_t sig, int exp, int frame_exp);
    wide_t kept;
    bit round_bit;
    bit rest;
    if (exp >= frame_exp) return sig << (exp - frame_exp);
    split(sig, frame_exp - exp, 1'b0, kept, round_bit, rest);
    kept[0] = kept[0] | round_bit | rest;
    return kept;
  endfunction

  // Sum of two finite nonzero values with a single rounding
  function automatic fp_result_t add_exact(bit sign_a, wide_t sig_a, int exp_a, bit sign_b,
                                           wide_t sig_b, int exp_b, int width, bit [2:0] rm);
    /*verilator no_inline_task*/
    int top_a = msb_index(sig_a) + exp_a;
    int top_b = msb_index(sig_b) + exp_b;
    int frame_exp = (top_a > top_b ? top_a : top_b) - FRAME_BITS;
    wide_t a = align(sig_a, exp_a, frame_exp);
    wide_t b = align(sig_b, exp_b, frame_exp);
    if (sign_a == sign_b) return round_pack(sign_a, a + b, frame_exp, 1'b0, width, rm);
    if (a == b) return result(zero_of(rm == RM_RDN, width), 5'd0);
    if (a > b) return round_pack(sign_a, a - b, frame_exp, 1'b0, width, rm);
    return round_pack(sign_b, b - a, frame_exp, 1'b0, width, rm);
  endfunction

  // ------------------------------------------------------------------
  // Arithmetic

  function automatic fp_result_t fp_add(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                        bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    fp_num_t b = unpack(b_bits, width);

    if (a.nan || b.nan) return nan_result(a.snan || b.snan, width);
    if (a.infinite && b.infinite && a.sign != b.sign) return nan_result(1'b1, width);
    if (a.infinite) return result(infinity(a.sign, width), 5'd0);
    if (b.infinite) return result(infinity(b.sign, width), 5'd0);
    if (a.zero && b.zero) begin
      if (a.sign == b.sign) return result(zero_of(a.sign, width), 5'd0);
      return result(zero_of(rm == RM_RDN, width), 5'd0);
    end
    if (a.zero) return result(b_bits & ~(~64'd0 << width), 5'd0);
    if (b.zero) return result(a_bits & ~(~64'd0 << width), 5'd0);
    return add_exact(a.sign, wide_t'(a.sig), a.exp, b.sign, wide_t'(b.sig), b.exp, width, rm);
  endfunction

  function automatic fp_result_t fp_sub(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                        bit [2:0] rm);
    return fp_add(a_bits, b_bits ^ (64'd1 << (width - 1)), width, rm);
  endfunction

  function automatic fp_result_t fp_mul(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                        bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    fp_num_t b = unpack(b_bits, width);
    bit sign = a.sign ^ b.sign;

    if (a.nan || b.nan) return nan_result(a.snan || b.snan, width);
    if ((a.infinite && b.zero) || (a.zero && b.infinite)) return nan_result(1'b1, width);
    if (a.infinite || b.infinite) return result(infinity(sign, width), 5'd0);
    if (a.zero || b.zero) return result(zero_of(sign, width), 5'd0);
    return round_pack(sign, wide_t'(a.sig) * wide_t'(b.sig), a.exp + b.exp, 1'b0, width, rm);
  endfunction

  // a * b + c with a single rounding
  function automatic fp_result_t fp_fma(bit [63:0] a_bits, bit [63:0] b_bits, bit [63:0] c_bits,
                                        int width, bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    fp_num_t b = unpack(b_bits, width);
    fp_num_t c = unpack(c_bits, width);
    bit sign = a.sign ^ b.sign;

    // An invalid product raises NV even when c is a quiet NaN
    if (a.nan || b.nan) return nan_result(a.snan || b.snan || c.snan, width);
    if ((a.infinite && b.zero) || (a.zero && b.infinite)) return nan_result(1'b1, width);
    if (c.nan) return nan_result(c.snan, width);
    if (a.infinite || b.infinite) begin
      if (c.infinite && c.sign != sign) return nan_result(1'b1, width);
      return result(infinity(sign, width), 5'd0);
    end
    if (c.infinite) return result(infinity(c.sign, width), 5'd0);
    if (a.zero || b.zero) begin
      if (!c.zero) return result(c_bits & ~(~64'd0 << width), 5'd0);
      if (c.sign == sign) return result(zero_of(sign, width), 5'd0);
      return result(zero_of(rm == RM_RDN, width), 5'd0);
    end
    if (c.zero)
      return round_pack(sign, wide_t'(a.sig) * wide_t'(b.sig), a.exp + b.exp, 1'b0, width, rm);
    return add_exact(
        sign,
        wide_t'(a.sig) * wide_t'(b.sig),
        a.exp + b.exp,
        c.sign,
        wide_t'(c.sig),
        c.exp,
        width,
        rm
    );
  endfunction

  function automatic fp_result_t fp_div(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                        bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    fp_num_t b = unpack(b_bits, width);
    bit sign = a.sign ^ b.sign;
    int shift = 64 + mant_bits(width) + 4;
    div_t numerator;
    div_t quotient;
    div_t remainder;

    if (a.nan || b.nan) return nan_result(a.snan || b.snan, width);
    if ((a.infinite && b.infinite) || (a.zero && b.zero)) return nan_result(1'b1, width);
    if (a.infinite) return result(infinity(sign, width), 5'd0);
    if (b.infinite) return result(zero_of(sign, width), 5'd0);
    if (b.zero) return result(infinity(sign, width), FLAG_DZ);
    if (a.zero) return result(zero_of(sign, width), 5'd0);

    // The quotient keeps at least mant_bits + 3 bits, so the remainder
    // only ever acts as a sticky bit
    numerator = div_t'(a.sig) << shift;
    quotient  = numerator / div_t'(b.sig);
    remainder = numerator % div_t'(b.sig);
    return round_pack(sign, wide_t'(quotient), a.exp - b.exp - shift, remainder != 0, width, rm);
  endfunction

  function automatic div_t isqrt(div_t value, output bit exact);
    div_t root = '0;
    div_t rest = value;
    div_t bit_value = div_t'(1) << (DIV_W - 2);
    while (bit_value > rest) bit_value = bit_value >> 2;
    while (bit_value != 0) begin
      if (rest >= root + bit_value) begin
        rest = rest - (root + bit_value);
        root = (root >> 1) + bit_value;
      end else begin
        root = root >> 1;
      end
      bit_value = bit_value >> 2;
    end
    exact = rest == 0;
    return root;
  endfunction

  function automatic fp_result_t fp_sqrt(bit [63:0] a_bits, int width, bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    int shift = mant_bits(width) + 4;
    div_t sig;
    div_t root;
    int exp;
    bit exact;

    if (a.nan) return nan_result(a.snan, width);
    if (a.zero) return result(zero_of(a.sign, width), 5'd0);
    if (a.sign) return nan_result(1'b1, width);
    if (a.infinite) return result(infinity(1'b0, width), 5'd0);

    sig = div_t'(a.sig);
    exp = a.exp;
    if (exp % 2 != 0) begin
      sig = sig << 1;
      exp = exp - 1;
    end
    root = isqrt(sig << (2 * shift), exact);
    return round_pack(1'b0, wide_t'(root), exp / 2 - shift, !exact, width, rm);
  endfunction

  // ------------------------------------------------------------------
  // Conversions

  function automatic fp_result_t fp_to_fp(bit [63:0] a_bits, int from_width, int to_width,
                                          bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, from_width);
    if (a.nan) return nan_result(a.snan, to_width);
    if (a.infinite) return result(infinity(a.sign, to_width), 5'd0);
    if (a.zero) return result(zero_of(a.sign, to_width), 5'd0);
    return round_pack(a.sign, wide_t'(a.sig), a.exp, 1'b0, to_width, rm);
  endfunction

  // Out-of-range and NaN inputs saturate and raise NV only, as RISC-V defines
  function automatic fp_result_t fp_to_int(bit [63:0] a_bits, int width, int int_width,
                                           bit is_signed, bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    bit [63:0] int_mask = int_width >= 64 ? ~64'd0 : ~(~64'd0 << int_width);
    bit [63:0] max_value = is_signed ? (int_mask >> 1) : int_mask;
    bit [63:0] min_value = is_signed ? (~max_value & int_mask) : 64'd0;
    wide_t magnitude;
    bit round_bit;
    bit rest;
    bit [63:0] value;

    if (a.nan) return result(max_value, FLAG_NV);
    if (a.infinite) return result(a.sign ? min_value : max_value, FLAG_NV);
    if (a.zero) return result(64'd0, 5'd0);
    if (a.exp > 64) return result(a.sign ? min_value : max_value, FLAG_NV);

    split(wide_t'(a.sig), -a.exp, 1'b0, magnitude, round_bit, rest);
    magnitude = magnitude + wide_t'(round_up(rm, a.sign, magnitude[0], round_bit, rest));

    if (!a.sign && magnitude > wide_t'(max_value)) return result(max_value, FLAG_NV);
    if (a.sign) begin
      wide_t limit = is_signed ? wide_t'(max_value) + 1 : wide_t'(0);
      if (magnitude > limit) return result(min_value, FLAG_NV);
    end
    value = a.sign ? (-magnitude[63:0]) & int_mask : magnitude[63:0];
    return result(value, (round_bit || rest) ? FLAG_NX : 5'd0);
  endfunction

  function automatic fp_result_t int_to_fp(bit [63:0] value, int int_width, bit is_signed,
                                           int width, bit [2:0] rm);
    /*verilator no_inline_task*/
    bit [63:0] int_mask = int_width >= 64 ? ~64'd0 : ~(~64'd0 << int_width);
    bit sign = is_signed && value[int_width-1];
    bit [63:0] magnitude = value & int_mask;
    if (sign) magnitude = (-magnitude) & int_mask;
    if (magnitude == 0) return result(zero_of(1'b0, width), 5'd0);
    return round_pack(sign, wide_t'(magnitude), 0, 1'b0, width, rm);
  endfunction

  // ------------------------------------------------------------------
  // Widening forms. The narrow operands are widened exactly and the wide
  // operation rounds once, so a signaling NaN raises NV in the widening.

  function automatic fp_result_t fp_widen(bit [63:0] a_bits, int width);
    return fp_to_fp(a_bits, width, 2 * width, RM_RNE);
  endfunction

  function automatic fp_result_t with_flags(fp_result_t r, bit [4:0] flags);
    r.flags |= flags;
    return r;
  endfunction

  function automatic fp_result_t fp_wadd(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                         bit [2:0] rm);
    fp_result_t a = fp_widen(a_bits, width);
    fp_result_t b = fp_widen(b_bits, width);
    return with_flags(fp_add(a.value, b.value, 2 * width, rm), a.flags | b.flags);
  endfunction

  function automatic fp_result_t fp_wsub(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                         bit [2:0] rm);
    fp_result_t a = fp_widen(a_bits, width);
    fp_result_t b = fp_widen(b_bits, width);
    return with_flags(fp_sub(a.value, b.value, 2 * width, rm), a.flags | b.flags);
  endfunction

  function automatic fp_result_t fp_wadd_w(bit [63:0] a_wide, bit [63:0] b_bits, int width,
                                           bit [2:0] rm);
    fp_result_t b = fp_widen(b_bits, width);
    return with_flags(fp_add(a_wide, b.value, 2 * width, rm), b.flags);
  endfunction

  function automatic fp_result_t fp_wsub_w(bit [63:0] a_wide, bit [63:0] b_bits, int width,
                                           bit [2:0] rm);
    fp_result_t b = fp_widen(b_bits, width);
    return with_flags(fp_sub(a_wide, b.value, 2 * width, rm), b.flags);
  endfunction

  function automatic fp_result_t fp_wmul(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                         bit [2:0] rm);
    fp_result_t a = fp_widen(a_bits, width);
    fp_result_t b = fp_widen(b_bits, width);
    return with_flags(fp_mul(a.value, b.value, 2 * width, rm), a.flags | b.flags);
  endfunction

  function automatic bit [63:0] negate(bit [63:0] bits, int width, bit enable);
    return enable ? bits ^ (64'd1 << (width - 1)) : bits;
  endfunction

  // (+-a * b) +- c; the negations flip operand signs as the RISC-V fnmadd forms do
  function automatic fp_result_t fp_muladd(bit [63:0] a_bits, bit [63:0] b_bits, bit [63:0] c_bits,
                                           int width, bit [2:0] rm, bit negate_product,
                                           bit negate_addend);
    return fp_fma(
        negate(
            a_bits, width, negate_product
        ),
        b_bits,
        negate(
            c_bits, width, negate_addend
        ),
        width,
        rm
    );
  endfunction

  function automatic fp_result_t fp_wmuladd(bit [63:0] a_bits, bit [63:0] b_bits, bit [63:0] c_wide,
                                            int width, bit [2:0] rm, bit negate_product,
                                            bit negate_addend);
    fp_result_t a = fp_widen(a_bits, width);
    fp_result_t b = fp_widen(b_bits, width);
    return with_flags(
        fp_muladd(
            a.value, b.value, c_wide, 2 * width, rm, negate_product, negate_addend
        ),
        a.flags | b.flags
    );
  endfunction

  // ------------------------------------------------------------------
  // Compares, min and max, sign injection, classify

  // -1, 0 or 1 for a < b, a == b, a > b; both operands must be ordered
  function automatic int order(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    fp_num_t a = unpack(a_bits, width);
    fp_num_t b = unpack(b_bits, width);
    bit [63:0] a_mag = a_bits & ~(~64'd0 << (width - 1));
    bit [63:0] b_mag = b_bits & ~(~64'd0 << (width - 1));
    if (a.zero && b.zero) return 0;
    if (a.sign != b.sign) return a.sign ? -1 : 1;
    if (a_mag == b_mag) return 0;
    return ((a_mag < b_mag) ^ a.sign) ? -1 : 1;
  endfunction

  function automatic bit either_nan(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return unpack(a_bits, width).nan || unpack(b_bits, width).nan;
  endfunction

  function automatic bit either_snan(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return unpack(a_bits, width).snan || unpack(b_bits, width).snan;
  endfunction

  // Quiet compares raise NV on signaling NaNs only
  function automatic fp_result_t fp_eq(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    bit [4:0] flags = either_snan(a_bits, b_bits, width) ? FLAG_NV : 5'd0;
    if (either_nan(a_bits, b_bits, width)) return result(64'd0, flags);
    return result(64'(order(a_bits, b_bits, width) == 0), flags);
  endfunction

  function automatic fp_result_t fp_ne(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    fp_result_t r = fp_eq(a_bits, b_bits, width);
    r.value = 64'(!r.value[0]);
    return r;
  endfunction

  // Ordering compares raise NV on any NaN
  function automatic fp_result_t fp_lt(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    if (either_nan(a_bits, b_bits, width)) return result(64'd0, FLAG_NV);
    return result(64'(order(a_bits, b_bits, width) < 0), 5'd0);
  endfunction

  function automatic fp_result_t fp_le(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    if (either_nan(a_bits, b_bits, width)) return result(64'd0, FLAG_NV);
    return result(64'(order(a_bits, b_bits, width) <= 0), 5'd0);
  endfunction

  function automatic fp_result_t fp_gt(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return fp_lt(b_bits, a_bits, width);
  endfunction

  function automatic fp_result_t fp_ge(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return fp_le(b_bits, a_bits, width);
  endfunction

  // minimumNumber and maximumNumber: a single NaN operand gives the other one,
  // two NaNs the canonical NaN, and -0 orders below +0
  function automatic fp_result_t min_max(bit [63:0] a_bits, bit [63:0] b_bits, int width,
                                         bit want_max);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    fp_num_t b = unpack(b_bits, width);
    bit [63:0] mask = width >= 64 ? ~64'd0 : ~(~64'd0 << width);
    bit [4:0] flags = (a.snan || b.snan) ? FLAG_NV : 5'd0;
    int a_order;
    if (a.nan && b.nan) return result(canonical_nan(width), flags);
    if (a.nan) return result(b_bits & mask, flags);
    if (b.nan) return result(a_bits & mask, flags);
    a_order = order(a_bits, b_bits, width);
    if (a_order == 0 && a.zero) a_order = a.sign == b.sign ? 0 : (a.sign ? -1 : 1);
    if (want_max) return result(((a_order >= 0) ? a_bits : b_bits) & mask, flags);
    return result(((a_order <= 0) ? a_bits : b_bits) & mask, flags);
  endfunction

  function automatic fp_result_t fp_min(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return min_max(a_bits, b_bits, width, 1'b0);
  endfunction

  function automatic fp_result_t fp_max(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return min_max(a_bits, b_bits, width, 1'b1);
  endfunction

  // Magnitude of a, sign from b
  function automatic fp_result_t fp_sgnj(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    bit [63:0] magnitude = a_bits & ~(~64'd0 << (width - 1));
    return result(magnitude | (64'(b_bits[width-1]) << (width - 1)), 5'd0);
  endfunction

  function automatic fp_result_t fp_sgnjn(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return fp_sgnj(a_bits, ~b_bits, width);
  endfunction

  function automatic fp_result_t fp_sgnjx(bit [63:0] a_bits, bit [63:0] b_bits, int width);
    return fp_sgnj(a_bits, a_bits ^ b_bits, width);
  endfunction

  // fclass mask: -inf, -normal, -subnormal, -0, +0, +subnormal, +normal, +inf, sNaN, qNaN
  function automatic fp_result_t fp_class(bit [63:0] a_bits, int width);
    fp_num_t a = unpack(a_bits, width);
    bit subnormal = !a.zero && ((a_bits >> mant_bits(width)) & ~(~64'd0 << exp_bits(width))) == 0;
    int index;
    if (a.snan) index = 8;
    else if (a.nan) index = 9;
    else if (a.infinite) index = a.sign ? 0 : 7;
    else if (a.zero) index = a.sign ? 3 : 4;
    else if (subnormal) index = a.sign ? 2 : 5;
    else index = a.sign ? 1 : 6;
    return result(64'd1 << index, 5'd0);
  endfunction

  // ------------------------------------------------------------------
  // Reciprocal and reciprocal square-root estimates (RISC-V V specification,
  // sections on vfrec7.v and vfrsqrt7.v)

  // verilog_format: off
  localparam byte unsigned REC7_TABLE[128] = '{
      127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
      99, 97, 96, 94, 93, 91, 90, 88, 87, 85, 84, 83, 81, 80, 79, 77,
      76, 75, 74, 72, 71, 70, 69, 68, 66, 65, 64, 63, 62, 61, 60, 59,
      58, 57, 56, 55, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45, 44, 43,
      42, 41, 40, 40, 39, 38, 37, 36, 35, 35, 34, 33, 32, 31, 31, 30,
      29, 28, 28, 27, 26, 25, 25, 24, 23, 23, 22, 21, 21, 20, 19, 19,
      18, 17, 17, 16, 15, 15, 14, 14, 13, 12, 12, 11, 11, 10, 9, 9,
      8, 8, 7, 7, 6, 5, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0
  };

  localparam byte unsigned RSQRT7_TABLE[128] = '{
      52, 51, 50, 48, 47, 46, 44, 43, 42, 41, 40, 39, 38, 36, 35, 34,
      33, 32, 31, 30, 30, 29, 28, 27, 26, 25, 24, 23, 23, 22, 21, 20,
      19, 19, 18, 17, 16, 16, 15, 14, 14, 13, 12, 12, 11, 10, 10, 9,
      9, 8, 7, 7, 6, 6, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
      127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
      100, 99, 97, 96, 95, 93, 92, 91, 90, 88, 87, 86, 85, 84, 83, 82,
      80, 79, 78, 77, 76, 75, 74, 73, 72, 71, 70, 70, 69, 68, 67, 66,
      65, 64, 63, 63, 62, 61, 60, 59, 59, 58, 57, 56, 56, 55, 54, 53
  };
  // verilog_format: on

  // Biased exponent and fraction of a nonzero finite value, subnormals
  // normalized: the exponent goes to 0 minus the leading zeros and the
  // fraction loses its leading one
  function automatic void normalize(bit [63:0] a_bits, int width, output int exponent,
                                    output bit [63:0] fraction);
    int m = mant_bits(width);
    exponent = int'((a_bits >> m) & ~(~64'd0 << exp_bits(width)));
    fraction = a_bits & ~(~64'd0 << m);
    if (exponent == 0) begin
      while (!fraction[m-1]) begin
        exponent--;
        fraction = fraction << 1;
      end
      fraction = (fraction << 1) & ~(~64'd0 << m);
    end
  endfunction

  function automatic fp_result_t fp_rec7(bit [63:0] a_bits, int width, bit [2:0] rm);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    int m = mant_bits(width);
    int bias = bias_of(width);
    int exponent;
    int out_exponent;
    bit [63:0] fraction;
    bit [63:0] out_fraction;

    if (a.nan) return nan_result(a.snan, width);
    if (a.infinite) return result(zero_of(a.sign, width), 5'd0);
    if (a.zero) return result(infinity(a.sign, width), FLAG_DZ);

    normalize(a_bits, width, exponent, fraction);
    out_exponent = 2 * bias - 1 - exponent;

    // Tiny subnormals overflow; the rounding mode picks infinity or the largest finite value
    if (out_exponent > 2 * bias) begin
      bit to_max = rm == RM_RTZ || (rm == RM_RDN && !a.sign) || (rm == RM_RUP && a.sign);
      return result(
          to_max ? max_finite(a.sign, width) : infinity(a.sign, width), FLAG_OF | FLAG_NX
      );
    end

    out_fraction = 64'(REC7_TABLE[int'(fraction>>(m-7))]) << (m - 7);
    if (out_exponent <= 0) begin
      out_fraction = (out_fraction | (64'd1 << m)) >> (1 - out_exponent);
      out_exponent = 0;
    end
    return result(pack(a.sign, out_exponent, out_fraction, width), 5'd0);
  endfunction

  function automatic fp_result_t fp_rsqrt7(bit [63:0] a_bits, int width);
    /*verilator no_inline_task*/
    fp_num_t a = unpack(a_bits, width);
    int m = mant_bits(width);
    int bias = bias_of(width);
    int exponent;
    int index;
    bit [63:0] fraction;

    if (a.nan) return nan_result(a.snan, width);
    if (a.zero) return result(infinity(a.sign, width), FLAG_DZ);
    if (a.sign) return nan_result(1'b1, width);
    if (a.infinite) return result(zero_of(1'b0, width), 5'd0);

    normalize(a_bits, width, exponent, fraction);
    index = ((exponent & 1) << 6) | int'(fraction >> (m - 6));
    return result(
        pack(1'b0, (3 * bias - 1 - exponent) / 2, 64'(RSQRT7_TABLE[index]) << (m - 7), width), 5'd0
    );
  endfunction

  // ------------------------------------------------------------------
  // One element of an FMA or FP divide unit operation. vs1 is the vs1
  // element or the scalar operand, vd the old destination element. sew is
  // vtype.SEW; wide operands and results are 2 * sew.

  function automatic fp_result_t fma_element(fma_op_e op, bit [63:0] vs2, bit [63:0] vs1,
                                             bit [63:0] vd, int sew, bit [2:0] rm);
    /*verilator no_inline_task*/
    case (op)
      mvu_pkg::FMA_ADD:    return fp_add(vs2, vs1, sew, rm);
      mvu_pkg::FMA_SUB:    return fp_sub(vs2, vs1, sew, rm);
      mvu_pkg::FMA_RSUB:   return fp_sub(vs1, vs2, sew, rm);
      mvu_pkg::FMA_MUL:    return fp_mul(vs2, vs1, sew, rm);
      mvu_pkg::FMA_MACC:   return fp_muladd(vs1, vs2, vd, sew, rm, 1'b0, 1'b0);
      mvu_pkg::FMA_NMACC:  return fp_muladd(vs1, vs2, vd, sew, rm, 1'b1, 1'b1);
      mvu_pkg::FMA_MSAC:   return fp_muladd(vs1, vs2, vd, sew, rm, 1'b0, 1'b1);
      mvu_pkg::FMA_NMSAC:  return fp_muladd(vs1, vs2, vd, sew, rm, 1'b1, 1'b0);
      mvu_pkg::FMA_MADD:   return fp_muladd(vs1, vd, vs2, sew, rm, 1'b0, 1'b0);
      mvu_pkg::FMA_NMADD:  return fp_muladd(vs1, vd, vs2, sew, rm, 1'b1, 1'b1);
      mvu_pkg::FMA_MSUB:   return fp_muladd(vs1, vd, vs2, sew, rm, 1'b0, 1'b1);
      mvu_pkg::FMA_NMSUB:  return fp_muladd(vs1, vd, vs2, sew, rm, 1'b1, 1'b0);
      mvu_pkg::FMA_WADD:   return fp_wadd(vs2, vs1, sew, rm);
      mvu_pkg::FMA_WSUB:   return fp_wsub(vs2, vs1, sew, rm);
      mvu_pkg::FMA_WADDW:  return fp_wadd_w(vs2, vs1, sew, rm);
      mvu_pkg::FMA_WSUBW:  return fp_wsub_w(vs2, vs1, sew, rm);
      mvu_pkg::FMA_WMUL:   return fp_wmul(vs2, vs1, sew, rm);
      mvu_pkg::FMA_WMACC:  return fp_wmuladd(vs1, vs2, vd, sew, rm, 1'b0, 1'b0);
      mvu_pkg::FMA_WNMACC: return fp_wmuladd(vs1, vs2, vd, sew, rm, 1'b1, 1'b1);
      mvu_pkg::FMA_WMSAC:  return fp_wmuladd(vs1, vs2, vd, sew, rm, 1'b0, 1'b1);
      mvu_pkg::FMA_WNMSAC: return fp_wmuladd(vs1, vs2, vd, sew, rm, 1'b1, 1'b0);
      default:             return result(64'd0, 5'd0);
    endcase
  endfunction

  function automatic fp_result_t fdiv_element(fdiv_op_e op, bit [63:0] vs2, bit [63:0] vs1, int sew,
                                              bit [2:0] rm);
    /*verilator no_inline_task*/
    int wide = 2 * sew;
    case (op)
      mvu_pkg::FDIV_DIV:           return fp_div(vs2, vs1, sew, rm);
      mvu_pkg::FDIV_RDIV:          return fp_div(vs1, vs2, sew, rm);
      mvu_pkg::FDIV_SQRT:          return fp_sqrt(vs2, sew, rm);
      mvu_pkg::FDIV_REC7:          return fp_rec7(vs2, sew, rm);
      mvu_pkg::FDIV_RSQRT7:        return fp_rsqrt7(vs2, sew);
      mvu_pkg::FDIV_MIN:           return fp_min(vs2, vs1, sew);
      mvu_pkg::FDIV_MAX:           return fp_max(vs2, vs1, sew);
      mvu_pkg::FDIV_SGNJ:          return fp_sgnj(vs2, vs1, sew);
      mvu_pkg::FDIV_SGNJN:         return fp_sgnjn(vs2, vs1, sew);
      mvu_pkg::FDIV_SGNJX:         return fp_sgnjx(vs2, vs1, sew);
      mvu_pkg::FDIV_MFEQ:          return fp_eq(vs2, vs1, sew);
      mvu_pkg::FDIV_MFNE:          return fp_ne(vs2, vs1, sew);
      mvu_pkg::FDIV_MFLT:          return fp_lt(vs2, vs1, sew);
      mvu_pkg::FDIV_MFLE:          return fp_le(vs2, vs1, sew);
      mvu_pkg::FDIV_MFGT:          return fp_gt(vs2, vs1, sew);
      mvu_pkg::FDIV_MFGE:          return fp_ge(vs2, vs1, sew);
      mvu_pkg::FDIV_CLASS:         return fp_class(vs2, sew);
      mvu_pkg::FDIV_CVT_XU_F:      return fp_to_int(vs2, sew, sew, 1'b0, rm);
      mvu_pkg::FDIV_CVT_X_F:       return fp_to_int(vs2, sew, sew, 1'b1, rm);
      mvu_pkg::FDIV_CVT_RTZ_XU_F:  return fp_to_int(vs2, sew, sew, 1'b0, RM_RTZ);
      mvu_pkg::FDIV_CVT_RTZ_X_F:   return fp_to_int(vs2, sew, sew, 1'b1, RM_RTZ);
      mvu_pkg::FDIV_CVT_F_XU:      return int_to_fp(vs2, sew, 1'b0, sew, rm);
      mvu_pkg::FDIV_CVT_F_X:       return int_to_fp(vs2, sew, 1'b1, sew, rm);
      mvu_pkg::FDIV_WCVT_XU_F:     return fp_to_int(vs2, sew, wide, 1'b0, rm);
      mvu_pkg::FDIV_WCVT_X_F:      return fp_to_int(vs2, sew, wide, 1'b1, rm);
      mvu_pkg::FDIV_WCVT_RTZ_XU_F: return fp_to_int(vs2, sew, wide, 1'b0, RM_RTZ);
      mvu_pkg::FDIV_WCVT_RTZ_X_F:  return fp_to_int(vs2, sew, wide, 1'b1, RM_RTZ);
      mvu_pkg::FDIV_WCVT_F_XU:     return int_to_fp(vs2, sew, 1'b0, wide, rm);
      mvu_pkg::FDIV_WCVT_F_X:      return int_to_fp(vs2, sew, 1'b1, wide, rm);
      mvu_pkg::FDIV_WCVT_F_F:      return fp_to_fp(vs2, sew, wide, rm);
      mvu_pkg::FDIV_NCVT_XU_F:     return fp_to_int(vs2, wide, sew, 1'b0, rm);
      mvu_pkg::FDIV_NCVT_X_F:      return fp_to_int(vs2, wide, sew, 1'b1, rm);
      mvu_pkg::FDIV_NCVT_RTZ_XU_F: return fp_to_int(vs2, wide, sew, 1'b0, RM_RTZ);
      mvu_pkg::FDIV_NCVT_RTZ_X_F:  return fp_to_int(vs2, wide, sew, 1'b1, RM_RTZ);
      mvu_pkg::FDIV_NCVT_F_XU:     return int_to_fp(vs2, wide, 1'b0, sew, rm);
      mvu_pkg::FDIV_NCVT_F_X:      return int_to_fp(vs2, wide, 1'b1, sew, rm);
      mvu_pkg::FDIV_NCVT_F_F:      return fp_to_fp(vs2, wide, sew, rm);
      mvu_pkg::FDIV_NCVT_ROD_F_F:  return fp_to_fp(vs2, wide, sew, RM_ODD);
      default:                     return result(64'd0, 5'd0);
    endcase
  endfunction

endpackage
