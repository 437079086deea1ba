#!/usr/bin/env python3
"""Write softfloat reference vectors for the FP self-test of the reference model.

Each line of <out>/vectors.txt is
    <op> <source width> <result width> <rm> <a> <b> <c> <result> <flags>
with operands and result in hex, bit patterns of the source and result formats.
Integer operands and results are two's complement in the low bits. Widening
operations give the narrow width as source; the addend c of a widening
multiply-add and the first operand of waddw/wsubw are wide. Compares return
0 or 1, classify the RISC-V fclass mask, and neither rounds (rm 0).
"""

import argparse
import os
import random

import softfloatpy as sf

FLOAT = {16: sf.Float16, 32: sf.Float32, 64: sf.Float64}
EXP_BITS = {16: 5, 32: 8, 64: 11}
MANT_BITS = {16: 10, 32: 23, 64: 52}
MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
# Round to odd is not in softfloatpy; vfncvt.rod is truncation with the
# inexact bit jammed into the result LSB, which is what we check it against.
RM_ODD = 6


def to_float(bits, width):
    return FLOAT[width].from_bytes(bits.to_bytes(width // 8, "big"))


def from_any(value):
    return int.from_bytes(value.to_bytes(), "big")


def pack(sign, biased, fraction, width):
    m = MANT_BITS[width]
    return (sign << (width - 1)) | (biased << m) | (fraction & ((1 << m) - 1))


def special(rng, width):
    """Zeros, infinities, NaNs, subnormals and values near overflow or underflow."""
    e = EXP_BITS[width]
    m = MANT_BITS[width]
    top = (1 << e) - 1
    sign = rng.getrandbits(1)
    kind = rng.randrange(9)
    if kind == 0:
        return pack(sign, 0, 0, width)
    if kind == 1:
        return pack(sign, top, 0, width)
    if kind == 2:
        return pack(sign, top, (1 << (m - 1)) | rng.getrandbits(m - 1), width)
    if kind == 3:
        return pack(sign, top, max(1, rng.getrandbits(m - 1)), width)
    if kind in (4, 5):
        fraction = rng.getrandbits(m) >> rng.randrange(m)
        return pack(sign, 0, max(1, fraction), width)
    if kind == 6:
        return pack(sign, top - 1 - rng.randrange(3), rng.getrandbits(m), width)
    if kind == 7:
        return pack(sign, 1 + rng.randrange(2), rng.getrandbits(m), width)
    return pack(sign, top - 1, (1 << m) - 1 - rng.randrange(4), width)


def ordinary(rng, width):
    e = EXP_BITS[width]
    m = MANT_BITS[width]
    if rng.random() < 0.5:
        return rng.getrandbits(width)
    bias = (1 << (e - 1)) - 1
    spread = min(bias - 1, 30)
    biased = bias + rng.randint(-spread, spread)
    return pack(rng.getrandbits(1), biased, rng.getrandbits(m), width)


def operand(rng, width):
    return special(rng, width) if rng.random() < 0.4 else ordinary(rng, width)


def near(rng, bits, width):
    """A value a few ulps or exponents away from bits, to exercise cancellation."""
    m = MANT_BITS[width]
    delta = rng.randint(-(1 << rng.randrange(m)), 1 << rng.randrange(m))
    value = (bits + delta) & ((1 << width) - 1)
    if rng.random() < 0.5:
        value ^= 1 << (width - 1)
    return value


def integer(rng, int_width):
    length = rng.randint(1, int_width)
    value = rng.getrandbits(length)
    if rng.random() < 0.5:
        value = -value
    if rng.random() < 0.1:
        value = rng.choice([0, 1, -1, (1 << (int_width - 1)) - 1, -(1 << (int_width - 1))])
    return value & ((1 << int_width) - 1)


def run(func, *args):
    sf.set_exception_flags(0)
    value = func(*args)
    return from_any(value), int(sf.get_exception_flags())


PREFIX = {16: "f16", 32: "f32", 64: "f64"}
CANONICAL_NAN = {16: 0x7E00, 32: 0x7FC00000, 64: 0x7FF8000000000000}


def sf_op(width, name):
    return getattr(sf, f"{PREFIX[width]}_{name}")


def is_nan(bits, width):
    m = MANT_BITS[width]
    top = (1 << EXP_BITS[width]) - 1
    return (bits >> m) & top == top and bits & ((1 << m) - 1) != 0


def sign_of(bits, width):
    return (bits >> (width - 1)) & 1


def negate(bits, width):
    return bits ^ (1 << (width - 1))


def write(out, name, source, target, rm, a, b, c, result, flags):
    out.write(f"{name} {source} {target} {rm} {a:x} {b:x} {c:x} {result:x} {flags:x}\n")


def fma_variant(name, a, b, c, width):
    """Operands of a*b+c for the sign variants of the multiply-add."""
    if name in ("fnmacc", "fnmsac", "wnmacc", "wnmsac"):
        a = negate(a, width)
    if name in ("fmsac", "fnmacc", "wmsac", "wnmacc"):
        c = negate(c, 2 * width if name[0] == "w" else width)
    return a, b, c


def addend_near_product(rng, a, b, width):
    product, _ = run(sf_op(width, "mul"), to_float(a, width), to_float(b, width))
    return near(rng, product ^ (1 << (width - 1)), width)


def gen_arith(rng, out, count):
    for width in (16, 32, 64):
        ops = {
            "add": sf_op(width, "add"),
            "sub": sf_op(width, "sub"),
            "mul": sf_op(width, "mul"),
            "fma": sf_op(width, "mul_add"),
            "div": sf_op(width, "div"),
            "sqrt": sf_op(width, "sqrt"),
        }
        for name, func in ops.items():
            for rm_index, mode in enumerate(MODES):
                sf.set_rounding_mode(mode)
                for _ in range(count):
                    a = operand(rng, width)
                    b = operand(rng, width)
                    c = operand(rng, width)
                    if name in ("add", "sub") and rng.random() < 0.3:
                        b = near(rng, a, width)
                    if name == "fma" and rng.random() < 0.3:
                        c = addend_near_product(rng, a, b, width)
                    if name == "sqrt":
                        result, flags = run(func, to_float(a, width))
                    elif name == "fma":
                        result, flags = run(func, to_float(a, width), to_float(b, width),
                                            to_float(c, width))
                    else:
                        result, flags = run(func, to_float(a, width), to_float(b, width))
                    write(out, name, width, width, rm_index, a, b, c, result, flags)

        # The other sign variants of the multiply-add
        for name, rm_index, mode in ((n, r, m) for n in ("fmsac", "fnmacc", "fnmsac")
                                     for r, m in enumerate(MODES)):
            sf.set_rounding_mode(mode)
            for _ in range(count):
                a = operand(rng, width)
                b = operand(rng, width)
                c = operand(rng, width)
                if rng.random() < 0.3:
                    c = addend_near_product(rng, a, b, width)
                    if name in ("fmsac", "fnmsac"):
                        c = negate(c, width)
                x, y, z = fma_variant(name, a, b, c, width)
                result, flags = run(ops["fma"], to_float(x, width), to_float(y, width),
                                    to_float(z, width))
                write(out, name, width, width, rm_index, a, b, c, result, flags)


def widened(bits, width):
    return sf_op(width, f"to_f{2 * width}")(to_float(bits, width))


def gen_widening(rng, out, count):
    """Widening add, subtract, multiply and multiply-add: exact widening, then the wide op."""
    for width in (16, 32):
        wide = 2 * width
        for name in ("wadd", "wsub", "waddw", "wsubw", "wmul", "wmacc", "wmsac", "wnmacc",
                     "wnmsac"):
            for rm_index, mode in enumerate(MODES):
                sf.set_rounding_mode(mode)
                for _ in range(count):
                    wide_first = name in ("waddw", "wsubw")
                    multiply_add = name in ("wmacc", "wmsac", "wnmacc", "wnmsac")
                    a = operand(rng, wide if wide_first else width)
                    b = operand(rng, width)
                    c = operand(rng, wide) if multiply_add else 0
                    if name in ("wadd", "wsub", "waddw", "wsubw"):
                        if rng.random() < 0.3:
                            narrow_a = from_any(sf_op(wide, f"to_f{width}")(to_float(a, wide)))
                            b = near(rng, narrow_a if wide_first else a, width)
                        sf.set_exception_flags(0)
                        left = to_float(a, wide) if wide_first else widened(a, width)
                        func = sf_op(wide, "add" if "add" in name else "sub")
                        value = func(left, widened(b, width))
                    elif name == "wmul":
                        sf.set_exception_flags(0)
                        value = sf_op(wide, "mul")(widened(a, width), widened(b, width))
                    else:
                        if rng.random() < 0.3:
                            product = from_any(sf_op(wide, "mul")(widened(a, width),
                                                                  widened(b, width)))
                            c = near(rng, negate(product, wide), wide)
                        x, y, z = fma_variant(name, a, b, c, width)
                        sf.set_exception_flags(0)
                        value = sf_op(wide, "mul_add")(widened(x, width), widened(y, width),
                                                       to_float(z, wide))
                    result = from_any(value)
                    flags = int(sf.get_exception_flags())
                    write(out, name, width, wide, rm_index, a, b, c, result, flags)


def min_max(width, a, b, want_max):
    """RISC-V fmin/fmax from the softfloat compares, flags included."""
    fa, fb = to_float(a, width), to_float(b, width)
    if want_max:
        pick_a = sf_op(width, "lt_quiet")(fb, fa) or (
            sf_op(width, "eq")(fb, fa) and sign_of(b, width))
    else:
        pick_a = sf_op(width, "lt_quiet")(fa, fb) or (
            sf_op(width, "eq")(fa, fb) and sign_of(a, width))
    if is_nan(a, width) and is_nan(b, width):
        return CANONICAL_NAN[width]
    return a if pick_a or is_nan(b, width) else b


def classify(bits, width):
    m = MANT_BITS[width]
    top = (1 << EXP_BITS[width]) - 1
    biased = (bits >> m) & top
    fraction = bits & ((1 << m) - 1)
    sign = sign_of(bits, width)
    if biased == top and fraction:
        return 1 << (9 if fraction >> (m - 1) else 8)
    if biased == top:
        return 1 << (0 if sign else 7)
    if biased == 0 and fraction == 0:
        return 1 << (3 if sign else 4)
    if biased == 0:
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def sign_inject(name, a, b, width):
    sign = sign_of(b, width)
    if name == "sgnjn":
        sign ^= 1
    elif name == "sgnjx":
        sign ^= sign_of(a, width)
    return (a & ((1 << (width - 1)) - 1)) | (sign << (width - 1))


def compare(name, width, a, b):
    fa, fb = to_float(a, width), to_float(b, width)
    if name == "eq":
        return sf_op(width, "eq")(fa, fb)
    if name == "ne":
        return not sf_op(width, "eq")(fa, fb)
    if name == "lt":
        return sf_op(width, "lt")(fa, fb)
    if name == "le":
        return sf_op(width, "le")(fa, fb)
    if name == "gt":
        return sf_op(width, "lt")(fb, fa)
    return sf_op(width, "le")(fb, fa)


def gen_compare(rng, out, count):
    """Compares, min and max, sign injection and classify; none of them rounds."""
    for width in (16, 32, 64):
        for name in ("eq", "ne", "lt", "le", "gt", "ge", "min", "max", "class", "sgnj", "sgnjn",
                     "sgnjx"):
            for _ in range(count):
                a = operand(rng, width)
                b = operand(rng, width)
                if rng.random() < 0.2:
                    b = a if rng.random() < 0.5 else negate(a, width)
                sf.set_exception_flags(0)
                if name in ("min", "max"):
                    result = min_max(width, a, b, name == "max")
                elif name == "class":
                    result = classify(a, width)
                elif name.startswith("sgnj"):
                    result = sign_inject(name, a, b, width)
                else:
                    result = int(compare(name, width, a, b))
                flags = int(sf.get_exception_flags())
                write(out, name, width, width, 0, a, b, 0, result, flags)


# Integer widths of the V and Zvfh conversions for each FP width
INT_WIDTHS = {16: (8, 16, 32), 32: (16, 32, 64), 64: (32, 64)}


def to_int(width, int_width, signed, a, mode):
    """fcvt to an integer of int_width bits as Spike does it: the 8 and 16-bit
    forms convert to 32 bits and saturate, keeping only NV when they do."""
    kind = "i" if signed else "ui"
    sf.set_exception_flags(0)
    if int_width >= 32:
        value = sf_op(width, f"to_{kind}{int_width}")(to_float(a, width), mode, True)
        return from_any(value), int(sf.get_exception_flags())
    value = from_any(sf_op(width, f"to_{kind}32")(to_float(a, width), mode, True))
    flags = int(sf.get_exception_flags())
    invalid = int(sf.ExceptionFlag.INVALID)
    if signed:
        if value >= 1 << 31:
            value -= 1 << 32
        low, high = -(1 << (int_width - 1)), (1 << (int_width - 1)) - 1
        if value > high:
            return high, invalid
        if value < low:
            return low & ((1 << int_width) - 1), invalid
        return value & ((1 << int_width) - 1), flags
    if value > (1 << int_width) - 1:
        return (1 << int_width) - 1, invalid
    return value, flags


def from_int(width, int_width, signed, value):
    kind = "i" if signed else "ui"
    source = max(int_width, 32)
    if signed and value >> (int_width - 1):
        value -= 1 << int_width
    value &= (1 << source) - 1
    int_type = getattr(sf, f"{'Int' if signed else 'UInt'}{source}")
    operand_value = int_type.from_bytes(value.to_bytes(source // 8, "big"))
    return run(getattr(sf, f"{kind}{source}_to_{PREFIX[width]}"), operand_value)


def rounding_integer(rng, int_width, width):
    """Integers that need rounding in the FP format: just past the significand,
    halfway cases, extremes."""
    m = MANT_BITS[width] + 1
    if int_width <= m or rng.random() < 0.3:
        return rng.choice([0, 1, (1 << int_width) - 1, 1 << (int_width - 1),
                           (1 << (int_width - 1)) - 1, (1 << int_width) - 2])
    top = rng.randint(m, int_width - 1)
    value = (1 << top) | (rng.getrandbits(top) & ~((1 << (top - m)) - 1))
    value |= rng.choice([0, 1 << (top - m), 1 << (top - m - 1) if top > m else 0, 1])
    return value & ((1 << int_width) - 1)


def gen_convert(rng, out, count):
    for source in (16, 32, 64):
        for target in (16, 32, 64):
            if source == target:
                continue
            func = getattr(sf, f"{PREFIX[source]}_to_{PREFIX[target]}")
            for rm_index, mode in enumerate(MODES):
                sf.set_rounding_mode(mode)
                for _ in range(count):
                    a = operand(rng, source)
                    result, flags = run(func, to_float(a, source))
                    write(out, "f2f", source, target, rm_index, a, 0, 0, result, flags)

    # Round to odd, narrowing only
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG)
    for source, target in ((32, 16), (64, 32)):
        func = getattr(sf, f"{PREFIX[source]}_to_{PREFIX[target]}")
        for _ in range(count):
            a = operand(rng, source)
            result, flags = run(func, to_float(a, source))
            nan_or_inf = (result >> MANT_BITS[target]) & ((1 << EXP_BITS[target]) - 1) == (
                (1 << EXP_BITS[target]) - 1)
            if flags & int(sf.ExceptionFlag.INEXACT) and not nan_or_inf:
                result |= 1
            write(out, "f2f", source, target, RM_ODD, a, 0, 0, result, flags)

    for width in (16, 32, 64):
        for int_width in INT_WIDTHS[width]:
            for signed, rm_index, mode in ((s, r, m) for s in (True, False)
                                           for r, m in enumerate(MODES)):
                sf.set_rounding_mode(mode)
                for _ in range(count):
                    draw = rng.random()
                    a = special(rng, width) if draw < 0.4 else ordinary(rng, width)
                    if 0.4 <= draw < 0.7:
                        # Values around the integer range and small fractions
                        e = EXP_BITS[width]
                        bias = (1 << (e - 1)) - 1
                        biased = bias + rng.randint(-2, min(int_width + 1, bias))
                        a = pack(rng.getrandbits(1), biased, rng.getrandbits(MANT_BITS[width]),
                                 width)
                    result, flags = to_int(width, int_width, signed, a, mode)
                    write(out, "f2i" if signed else "f2u", width, int_width, rm_index, a, 0, 0,
                          result, flags)

                    if rng.random() < 0.3:
                        value = rounding_integer(rng, int_width, width)
                    else:
                        value = integer(rng, int_width)
                    result, flags = from_int(width, int_width, signed, value)
                    write(out, "i2f" if signed else "u2f", int_width, width, rm_index, value, 0,
                          0, result, flags)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--count", type=int, default=2000,
                        help="operand sets per operation, format and rounding mode")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "vectors.txt"), "w") as out:
        gen_arith(rng, out, args.count)
        gen_widening(rng, out, args.count)
        gen_compare(rng, out, args.count)
        gen_convert(rng, out, args.count)


if __name__ == "__main__":
    main()
