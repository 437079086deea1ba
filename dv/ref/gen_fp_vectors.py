#!/usr/bin/env python3
"""Write softfloat reference vectors for the FP self-test of the reference model.

Each line of <out>/vectors.txt is
    <op> <source width> <result width> <rm> <a> <b> <c> <result> <flags>
with operands and result in hex, bit patterns of the source and result formats.
Integer operands and results are two's complement in the low bits.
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


def gen_arith(rng, out, count):
    for width in (16, 32, 64):
        prefix = {16: "f16", 32: "f32", 64: "f64"}[width]
        ops = {
            "add": getattr(sf, prefix + "_add"),
            "sub": getattr(sf, prefix + "_sub"),
            "mul": getattr(sf, prefix + "_mul"),
            "fma": getattr(sf, prefix + "_mul_add"),
            "div": getattr(sf, prefix + "_div"),
            "sqrt": getattr(sf, prefix + "_sqrt"),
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
                        product, _ = run(getattr(sf, prefix + "_mul"), to_float(a, width),
                                         to_float(b, width))
                        c = near(rng, product ^ (1 << (width - 1)), width)
                    if name == "sqrt":
                        result, flags = run(func, to_float(a, width))
                    elif name == "fma":
                        result, flags = run(func, to_float(a, width), to_float(b, width),
                                            to_float(c, width))
                    else:
                        result, flags = run(func, to_float(a, width), to_float(b, width))
                    out.write(f"{name} {width} {width} {rm_index} {a:x} {b:x} {c:x} "
                              f"{result:x} {flags:x}\n")


def gen_convert(rng, out, count):
    names = {16: "f16", 32: "f32", 64: "f64"}
    for source in (16, 32, 64):
        for target in (16, 32, 64):
            if source == target:
                continue
            func = getattr(sf, f"{names[source]}_to_{names[target]}")
            for rm_index, mode in enumerate(MODES):
                sf.set_rounding_mode(mode)
                for _ in range(count):
                    a = operand(rng, source)
                    result, flags = run(func, to_float(a, source))
                    out.write(f"f2f {source} {target} {rm_index} {a:x} 0 0 {result:x} {flags:x}\n")

    # Round to odd, narrowing only
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG)
    for source, target in ((32, 16), (64, 32)):
        func = getattr(sf, f"{names[source]}_to_{names[target]}")
        for _ in range(count):
            a = operand(rng, source)
            result, flags = run(func, to_float(a, source))
            nan_or_inf = (result >> MANT_BITS[target]) & ((1 << EXP_BITS[target]) - 1) == (
                (1 << EXP_BITS[target]) - 1)
            if flags & int(sf.ExceptionFlag.INEXACT) and not nan_or_inf:
                result |= 1
            out.write(f"f2f {source} {target} {RM_ODD} {a:x} 0 0 {result:x} {flags:x}\n")

    for width in (16, 32, 64):
        for int_width in (32, 64):
            for signed in (True, False):
                kind = "i" if signed else "ui"
                to_int = getattr(sf, f"{names[width]}_to_{kind}{int_width}")
                from_int = getattr(sf, f"{kind}{int_width}_to_{names[width]}")
                int_type = getattr(sf, f"{'Int' if signed else 'UInt'}{int_width}")
                op_to = "f2i" if signed else "f2u"
                op_from = "i2f" if signed else "u2f"
                for rm_index, mode in enumerate(MODES):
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
                        result, flags = run(to_int, to_float(a, width), mode, True)
                        out.write(f"{op_to} {width} {int_width} {rm_index} {a:x} 0 0 "
                                  f"{result:x} {flags:x}\n")
                        value = integer(rng, int_width)
                        operand_value = int_type.from_bytes(value.to_bytes(int_width // 8, "big"))
                        result, flags = run(from_int, operand_value)
                        out.write(f"{op_from} {int_width} {width} {rm_index} {value:x} 0 0 "
                                  f"{result:x} {flags:x}\n")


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
        gen_convert(rng, out, args.count)


if __name__ == "__main__":
    main()
