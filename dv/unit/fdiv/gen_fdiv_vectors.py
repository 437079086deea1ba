#!/usr/bin/env python3
"""Stream softfloat reference vectors for the FP divide unit testbench.

Lines are those of dv/ref/gen_fp_vectors.py,
    <op> <source width> <result width> <rm> <a> <b> <c> <result> <flags>
in hex. Conversions are written as f2i, f2u, i2f, u2f and f2f with their two
widths. Compare results are one bit. vfrec7 and vfrsqrt7 have no softfloat
model, so their result and flags fields are 0 and the testbench takes the
expected value from the reference model.
"""

import argparse
import os
import random
import sys

import softfloatpy as sf

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ref"))
import gen_fp_vectors as fpv  # noqa: E402

NAMES = {16: "f16", 32: "f32", 64: "f64"}
RM_ODD = fpv.RM_ODD
MIN_SPECIAL = 0.30

# Op name to (kind, source width, destination width). The width argument is
# the FP width of the source of an FP to X conversion and of the destination
# of an integer to FP conversion.
SHAPES = {
    "f2i": lambda w: ("f2i", w, w), "f2u": lambda w: ("f2u", w, w),
    "i2f": lambda w: ("i2f", w, w), "u2f": lambda w: ("u2f", w, w),
    "wf2i": lambda w: ("f2i", w, 2 * w), "wf2u": lambda w: ("f2u", w, 2 * w),
    "wi2f": lambda w: ("i2f", w // 2, w), "wu2f": lambda w: ("u2f", w // 2, w),
    "wf2f": lambda w: ("f2f", w, 2 * w),
    "nf2i": lambda w: ("f2i", w, w // 2), "nf2u": lambda w: ("f2u", w, w // 2),
    "ni2f": lambda w: ("i2f", 2 * w, w), "nu2f": lambda w: ("u2f", 2 * w, w),
    "nf2f": lambda w: ("f2f", w, w // 2),
}
BINARY = ("div", "feq", "fne", "flt", "fle", "fgt", "fge", "fmin", "fmax", "sgnj", "sgnjn",
          "sgnjx")
UNARY = ("sqrt", "rec7", "rsqrt7", "class")


def fp_special(bits, width):
    """Zero, subnormal, infinity, NaN or within three binades of overflow."""
    e = fpv.EXP_BITS[width]
    biased = (bits >> fpv.MANT_BITS[width]) & ((1 << e) - 1)
    return biased == 0 or biased >= (1 << e) - 4


def int_special(value, width):
    """Zero, one, minus one, or a magnitude of at least 2^(width-2)."""
    signed = value - (1 << width) if value >> (width - 1) else value
    return value in (0, 1, (1 << width) - 1) or abs(signed) >= 1 << (width - 2)


def int_draw(rng, width, special):
    if special:
        extreme = [0, 1, (1 << width) - 1, (1 << (width - 1)) - 1, 1 << (width - 1),
                   (1 << width) - 1 - rng.getrandbits(width - 2)]
        extreme.append((1 << (width - 2)) | rng.getrandbits(width - 2))
        extreme.append((1 << width) - ((1 << (width - 2)) | rng.getrandbits(width - 2)))
        return rng.choice(extreme) & ((1 << width) - 1)
    value = fpv.integer(rng, width)
    while int_special(value, width):
        value = rng.getrandbits(rng.randint(1, width - 2))
    return value


def fp_draw(rng, width, special):
    if special:
        value = fpv.special(rng, width)
        while not fp_special(value, width):
            value = fpv.special(rng, width)
        return value
    return fpv.ordinary(rng, width)


def fp_fields(bits, width):
    m = fpv.MANT_BITS[width]
    e = fpv.EXP_BITS[width]
    sign = bits >> (width - 1)
    biased = (bits >> m) & ((1 << e) - 1)
    mant = bits & ((1 << m) - 1)
    top = (1 << e) - 1
    nan = biased == top and mant != 0
    snan = nan and not (mant >> (m - 1))
    return sign, biased, mant, nan, snan


def canonical(width):
    m = fpv.MANT_BITS[width]
    e = fpv.EXP_BITS[width]
    return (((1 << e) - 1) << m) | (1 << (m - 1))


def min_max(a, b, width, want_max):
    """IEEE 754-2019 minimumNumber and maximumNumber, -0 below +0."""
    _, _, _, a_nan, a_snan = fp_fields(a, width)
    _, _, _, b_nan, b_snan = fp_fields(b, width)
    flags = 16 if (a_snan or b_snan) else 0
    if a_nan and b_nan:
        return canonical(width), flags
    if a_nan:
        return b, flags
    if b_nan:
        return a, flags

    def key(bits):
        magnitude = bits & ((1 << (width - 1)) - 1)
        return (-magnitude - 1) if bits >> (width - 1) else magnitude

    a_less = key(a) < key(b)
    return (b if a_less else a) if want_max else (a if a_less else b), flags


def classify(a, width):
    sign, biased, mant, nan, snan = fp_fields(a, width)
    top = (1 << fpv.EXP_BITS[width]) - 1
    if nan:
        return 1 << (8 if snan else 9)
    if biased == top:
        index = 0
    elif biased == 0 and mant == 0:
        index = 3
    elif biased == 0:
        index = 2
    else:
        index = 1
    return 1 << (index if sign else 7 - index)


def run_int(func):
    sf.set_exception_flags(0)
    value = func()
    return value, int(sf.get_exception_flags())


def saturate(value, flags, width, signed):
    """Narrow a 32-bit conversion result as Spike's f16_to_i16 and kin do."""
    low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
    if value > high:
        return high, 16
    if value < low:
        return low, 16
    return value, flags


def to_int(a, src, dst, signed, mode):
    kind = "i" if signed else "ui"
    wide = 64 if dst == 64 else 32
    func = getattr(sf, f"{NAMES[src]}_to_{kind}{wide}")
    value, flags = run_int(lambda: func(fpv.to_float(a, src), mode, True))
    value = int.from_bytes(value.to_bytes(), "big", signed=signed)
    if dst < 32:
        value, flags = saturate(value, flags, dst, signed)
    return value & ((1 << dst) - 1), flags


def from_int(value, src, dst, signed):
    kind = "i" if signed else "ui"
    wide = 64 if src == 64 else 32
    if signed and value >> (src - 1):
        value -= 1 << src
    int_type = getattr(sf, f"{'Int' if signed else 'UInt'}{wide}")
    operand = int_type.from_bytes((value & ((1 << wide) - 1)).to_bytes(wide // 8, "big"))
    return fpv.run(getattr(sf, f"{kind}{wide}_to_{NAMES[dst]}"), operand)


def to_float(a, src, dst, rm):
    result, flags = fpv.run(getattr(sf, f"{NAMES[src]}_to_{NAMES[dst]}"), fpv.to_float(a, src))
    if rm == RM_ODD:
        top = (1 << fpv.EXP_BITS[dst]) - 1
        if flags & 1 and ((result >> fpv.MANT_BITS[dst]) & top) != top:
            result |= 1
    return result, flags


def one_set(rng, op, width, rm, special):
    """Operands, result and flags of one set, in the line's field order."""
    prefix = NAMES.get(width)
    if op in SHAPES:
        kind, src, dst = SHAPES[op](width)
        if kind in ("i2f", "u2f"):
            a = int_draw(rng, src, special)
            result, flags = from_int(a, src, dst, kind == "i2f")
        else:
            a = fp_draw(rng, src, special)
            if 0.4 < rng.random() < 0.7 and not special and kind != "f2f":
                bias = (1 << (fpv.EXP_BITS[src] - 1)) - 1
                biased = bias + rng.randint(-2, min(dst + 1, bias))
                a = fpv.pack(rng.getrandbits(1), biased, rng.getrandbits(fpv.MANT_BITS[src]), src)
            if kind == "f2f":
                result, flags = to_float(a, src, dst, rm)
            else:
                result, flags = to_int(a, src, dst, kind == "f2i", fpv.MODES[min(rm, 4)])
        hit = int_special(a, src) if kind in ("i2f", "u2f") else fp_special(a, src)
        return kind, src, dst, a, 0, result, flags, hit

    a = fp_draw(rng, width, special)
    b = fp_draw(rng, width, special and rng.random() < 0.5) if op in BINARY else 0
    if op in BINARY and rng.random() < 0.15:
        b = a if rng.random() < 0.5 else a ^ (1 << (width - 1))
    fa, fb = fpv.to_float(a, width), fpv.to_float(b, width)
    if op == "div":
        result, flags = fpv.run(getattr(sf, prefix + "_div"), fa, fb)
    elif op == "sqrt":
        result, flags = fpv.run(getattr(sf, prefix + "_sqrt"), fa)
    elif op in ("feq", "fne"):
        result, flags = run_int(lambda: int(getattr(sf, prefix + "_eq")(fa, fb)))
        result ^= op == "fne"
    elif op in ("flt", "fle"):
        result, flags = run_int(lambda: int(getattr(sf, prefix + "_" + op[1:])(fa, fb)))
    elif op in ("fgt", "fge"):
        name = "_lt" if op == "fgt" else "_le"
        result, flags = run_int(lambda: int(getattr(sf, prefix + name)(fb, fa)))
    elif op in ("fmin", "fmax"):
        result, flags = min_max(a, b, width, op == "fmax")
    elif op.startswith("sgnj"):
        sign_bit = 1 << (width - 1)
        sign = {"sgnj": b, "sgnjn": ~b, "sgnjx": a ^ b}[op] & sign_bit
        result, flags = (a & ~sign_bit) | sign, 0
    elif op == "class":
        result, flags = classify(a, width), 0
    else:
        result, flags = 0, 0
    hit = fp_special(a, width) or (op in BINARY and fp_special(b, width))
    return op, width, width, a, b, int(result), flags, hit


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--op", choices=sorted(BINARY + UNARY + tuple(SHAPES)))
    parser.add_argument("--width", type=int, help="FP width: 16, 32 or 64")
    parser.add_argument("--rm", type=int, default=0, help="0 to 4 as frm, 6 for round to odd")
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", help="generate every fdiv line of this fpvec.list instead")
    args = parser.parse_args()

    if args.list:
        with open(args.list) as listing:
            for text in listing:
                fields = text.split()
                if len(fields) == 4 and fields[0] == "fdiv":
                    stream(parser, fields[1], int(fields[2]), int(fields[3]), args.count,
                           args.seed)
        return
    if args.op is None or args.width is None:
        parser.error("--op and --width are required without --list")
    stream(parser, args.op, args.width, args.rm, args.count, args.seed)


def stream(parser, op_name, width, rm, count, seed):
    """Write count sets of one op, width and rounding mode."""

    if op_name in SHAPES:
        kind, src, dst = SHAPES[op_name](width)
        fp_widths = [w for w, k in ((src, kind[0]), (dst, kind[2])) if k == "f"]
        legal = all(w in NAMES for w in fp_widths) and {src, dst} <= {8, 16, 32, 64}
    else:
        legal = width in NAMES
    if not legal or rm not in (0, 1, 2, 3, 4, RM_ODD) or (rm == RM_ODD and op_name != "nf2f"):
        parser.error(f"no {op_name} at width {width} with rm {rm}")

    rng = random.Random(seed * 7919 + width * 31 + rm + sum(map(ord, op_name)) * 104729)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG if rm == RM_ODD else fpv.MODES[rm])

    specials = 0
    out = sys.stdout
    for index in range(count):
        # Draw a special set whenever the running share falls below 35 percent
        special = rng.random() < 0.3 or specials < 0.35 * (index + 1)
        op, src, dst, a, b, result, flags, hit = one_set(rng, op_name, width, rm, special)
        specials += hit
        out.write(f"{op} {src} {dst} {rm} {a:x} {b:x} 0 {result:x} {flags:x}\n")

    share = specials / max(count, 1)
    if count == 0 or share < MIN_SPECIAL:
        print(f"gen_fdiv_vectors: {op_name} {width} {rm}: only {share:.0%} special sets",
              file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
