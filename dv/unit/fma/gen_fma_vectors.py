#!/usr/bin/env python3
"""Stream softfloat reference vectors for the FMA unit to stdout.

Each line is
    <op> <source width> <result width> <rm> <a> <b> <c> <result> <flags>
in hex, where a is vs1 (or the scalar), b is vs2 and c is the old vd. Unused
operands are 0. The widening ops have a of the source width, b of the source
width except for fwaddw and fwsubw, where it is of the result width, and c of
the result width. Each narrow source is widened exactly, then one softfloat
operation runs at the result width, as Spike does.
"""

import argparse
import os
import random
import sys

import softfloatpy as sf

# Leave no bytecode cache in dv/ref
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ref"))
from gen_fp_vectors import (EXP_BITS, MANT_BITS, MODES, from_any, near, operand, pack,  # noqa: E402
                            to_float)

PREFIX = {16: "f16", 32: "f32", 64: "f64"}
SPECIAL_MIN_PCT = 30

# name: (form, widening, b is wide, negate product, negate addend)
# Forms: add is b + a, rsub is a - b, mul is b * a, macc is a * b + c and
# madd is a * c + b. Negations apply before the fused operation.
OPS = {
    "fadd": ("add", False, False, False, False),
    "fsub": ("add", False, False, False, True),
    "frsub": ("rsub", False, False, False, False),
    "fmul": ("mul", False, False, False, False),
    "fmacc": ("macc", False, False, False, False),
    "fnmacc": ("macc", False, False, True, True),
    "fmsac": ("macc", False, False, False, True),
    "fnmsac": ("macc", False, False, True, False),
    "fmadd": ("madd", False, False, False, False),
    "fnmadd": ("madd", False, False, True, True),
    "fmsub": ("madd", False, False, False, True),
    "fnmsub": ("madd", False, False, True, False),
    "fwadd": ("add", True, False, False, False),
    "fwsub": ("add", True, False, False, True),
    "fwaddw": ("add", True, True, False, False),
    "fwsubw": ("add", True, True, False, True),
    "fwmul": ("mul", True, False, False, False),
    "fwmacc": ("macc", True, False, False, False),
    "fwnmacc": ("macc", True, False, True, True),
    "fwmsac": ("macc", True, False, False, True),
    "fwnmsac": ("macc", True, False, True, False),
}


def widths_of(name, width):
    """Widths of a, b, c and the result."""
    _, widening, wide_b, _, _ = OPS[name]
    dst = 2 * width if widening else width
    return (width, dst if wide_b else width, dst, dst)


def uses_c(name):
    return OPS[name][0] in ("macc", "madd")


def valid_widths(name):
    return (16, 32) if OPS[name][1] else (16, 32, 64)


def is_special(bits, width):
    """Zero, subnormal, infinity, NaN or within 2^3 of overflow."""
    e = EXP_BITS[width]
    biased = (bits >> MANT_BITS[width]) & ((1 << e) - 1)
    return biased == 0 or biased >= (1 << e) - 4


def is_subnormal(bits, width):
    m = MANT_BITS[width]
    biased = (bits >> m) & ((1 << EXP_BITS[width]) - 1)
    return biased == 0 and bits & ((1 << m) - 1) != 0


def subnormal(rng, width):
    m = MANT_BITS[width]
    fraction = max(1, rng.getrandbits(m) >> rng.randrange(m))
    return pack(rng.getrandbits(1), 0, fraction, width)


def widen(bits, source, target):
    value = to_float(bits, source)
    if source == target:
        return value
    return getattr(sf, f"{PREFIX[source]}_to_{PREFIX[target]}")(value)


def negate(value, width):
    return to_float(from_any(value) ^ (1 << (width - 1)), width)


def compute(name, width, a, b, c):
    """Result bits and flags of one operand set, rounding mode already set."""
    form, _, _, neg_prod, neg_add = OPS[name]
    wa, wb, wc, dst = widths_of(name, width)
    p = PREFIX[dst]
    sf.set_exception_flags(0)
    fa = widen(a, wa, dst)
    fb = widen(b, wb, dst)
    if form == "add":
        func = getattr(sf, p + ("_sub" if neg_add else "_add"))
        value = func(fb, fa)
    elif form == "rsub":
        value = getattr(sf, p + "_sub")(fa, fb)
    elif form == "mul":
        value = getattr(sf, p + "_mul")(fb, fa)
    else:
        fc = widen(c, wc, dst)
        x, y, z = (fa, fb, fc) if form == "macc" else (fa, fc, fb)
        if neg_prod:
            x = negate(x, dst)
        if neg_add:
            z = negate(z, dst)
        value = getattr(sf, p + "_mul_add")(x, y, z)
    return from_any(value), int(sf.get_exception_flags())


def draw(rng, name, width):
    """One operand set: mostly the shared drawing, with cancellation and
    subnormal cases mixed in."""
    form, widening, _, _, _ = OPS[name]
    wa, wb, wc, dst = widths_of(name, width)
    a = operand(rng, wa)
    b = operand(rng, wb)
    c = operand(rng, wc) if uses_c(name) else 0
    pick = rng.random()
    if widening and pick < 0.25:
        # Subnormal narrow sources, and wide addends that are subnormal, zero
        # or cancel the product
        a = subnormal(rng, wa) if rng.random() < 0.7 else operand(rng, wa)
        b = subnormal(rng, wb) if rng.random() < 0.7 else operand(rng, wb)
        if uses_c(name) or wb == dst:
            kind = rng.randrange(4)
            wide = subnormal(rng, dst) if kind < 2 else (0 if kind == 2 else operand(rng, dst))
            if uses_c(name):
                c = wide
            else:
                b = wide
        if rng.random() < 0.3:
            a = pack(rng.getrandbits(1), 0, 0, wa)
    elif pick < 0.5:
        if form == "add" and wa == wb:
            b = near(rng, a ^ (1 << (wa - 1)), wa)
        elif form in ("macc", "madd") and not widening:
            x, y = (a, b) if form == "macc" else (a, c)
            sf.set_exception_flags(0)
            product = from_any(getattr(sf, PREFIX[dst] + "_mul")(to_float(x, dst),
                                                                 to_float(y, dst)))
            target = near(rng, product ^ (1 << (dst - 1)), dst)
            if form == "macc":
                c = target
            else:
                b = target
        elif form == "macc" and widening:
            sf.set_exception_flags(0)
            product = from_any(getattr(sf, PREFIX[dst] + "_mul")(widen(a, wa, dst),
                                                                 widen(b, wb, dst)))
            c = near(rng, product ^ (1 << (dst - 1)), dst)
    return a, b, c


def special_set(name, width, a, b, c):
    wa, wb, wc, _ = widths_of(name, width)
    used = [(a, wa), (b, wb)] + ([(c, wc)] if uses_c(name) else [])
    return any(is_special(bits, w) for bits, w in used)


def combinations(op, width, rm):
    names = list(OPS) if op == "all" else [op]
    for name in names:
        widths = valid_widths(name) if width == "all" else [int(width)]
        for w in widths:
            if w not in valid_widths(name):
                raise SystemExit(f"{name} has no width {w}")
            modes = range(len(MODES)) if rm == "all" else [int(rm)]
            for mode in modes:
                yield name, w, mode


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--op", required=True, help="operation name, or all")
    parser.add_argument("--width", required=True, help="source SEW 16, 32 or 64, or all")
    parser.add_argument("--rm", required=True, help="rounding mode 0 to 4, or all")
    parser.add_argument("--count", type=int, default=1000,
                        help="operand sets per operation, width and rounding mode")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.op != "all" and args.op not in OPS:
        raise SystemExit(f"unknown op {args.op}")

    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    total = 0
    specials = 0
    out = sys.stdout
    for name, width, mode in combinations(args.op, args.width, args.rm):
        _, _, _, dst = widths_of(name, width)
        lines = []
        for _ in range(args.count):
            a, b, c = draw(rng, name, width)
            sf.set_rounding_mode(MODES[mode])
            result, flags = compute(name, width, a, b, c)
            total += 1
            specials += special_set(name, width, a, b, c)
            lines.append(f"{name} {width} {dst} {mode} {a:x} {b:x} {c:x} {result:x} {flags:x}\n")
        try:
            out.writelines(lines)
        except BrokenPipeError:
            return 1
    out.flush()
    pct = 100.0 * specials / max(total, 1)
    print(f"gen_fma_vectors: {total} sets, {specials} special ({pct:.1f} %)", file=sys.stderr)
    if total and pct < SPECIAL_MIN_PCT:
        print(f"gen_fma_vectors: special share below {SPECIAL_MIN_PCT} %", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
