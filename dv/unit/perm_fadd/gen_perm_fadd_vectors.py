#!/usr/bin/env python3
"""Stream softfloat reference vectors for the reduction engine's FP adder to stdout.

Each line is
    <op> <width> <rm> <a> <b> <result> <flags>
in hex, with op one of add, min, max and widen. For widen, width is the
source width, b is 0 and the result has twice the width. min and max follow
the RISC-V fmin/fmax rules: a NaN operand gives the other one, two NaNs give
the canonical NaN, -0 orders below +0 and a signaling NaN raises NV.
"""

import argparse
import os
import random
import sys

import softfloatpy as sf

# Leave no bytecode cache in dv/ref
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ref"))
from gen_fp_vectors import EXP_BITS, MANT_BITS, MODES, from_any, near, operand, pack, to_float  # noqa: E402

PREFIX = {16: "f16", 32: "f32", 64: "f64"}
CANONICAL_NAN = {16: 0x7E00, 32: 0x7FC00000, 64: 0x7FF8000000000000}
WIDTHS = {"add": (16, 32, 64), "min": (16, 32, 64), "max": (16, 32, 64), "widen": (16, 32)}
SPECIAL_MIN_PCT = 30


def func(width, name):
    return getattr(sf, f"{PREFIX[width]}_{name}")


def biased_of(bits, width):
    return (bits >> MANT_BITS[width]) & ((1 << EXP_BITS[width]) - 1)


def is_nan(bits, width):
    return biased_of(bits, width) == (1 << EXP_BITS[width]) - 1 and bits & ((1 << MANT_BITS[width]) - 1)


def is_special(bits, width):
    """Zero, subnormal, infinity, NaN or within 2^3 of overflow."""
    biased = biased_of(bits, width)
    return biased == 0 or biased >= (1 << EXP_BITS[width]) - 4


def min_max(width, a, b, want_max):
    """Result of fmin/fmax; the quiet compares raise NV for a signaling NaN."""
    fa, fb = to_float(a, width), to_float(b, width)
    sign_a = a >> (width - 1)
    sign_b = b >> (width - 1)
    if want_max:
        a_wins = func(width, "lt_quiet")(fb, fa)
    else:
        a_wins = func(width, "lt_quiet")(fa, fb)
    if func(width, "eq")(fa, fb):
        # Equal values differ only for zeros of opposite sign
        a_wins = bool(sign_a) != want_max if sign_a != sign_b else True
    if is_nan(a, width) and is_nan(b, width):
        return CANONICAL_NAN[width]
    if is_nan(a, width):
        return b
    if is_nan(b, width):
        return a
    return a if a_wins else b


def compute(op, width, a, b):
    sf.set_exception_flags(0)
    if op == "add":
        result = from_any(func(width, "add")(to_float(a, width), to_float(b, width)))
    elif op == "widen":
        result = from_any(func(width, f"to_{PREFIX[2 * width]}")(to_float(a, width)))
    else:
        result = min_max(width, a, b, op == "max")
    return result, int(sf.get_exception_flags())


def with_exponent(rng, width, biased):
    top = (1 << EXP_BITS[width]) - 1
    biased = max(0, min(top - 1, biased))
    return pack(rng.getrandbits(1), biased, rng.getrandbits(MANT_BITS[width]), width)


def draw(rng, op, width):
    """One operand pair, weighted towards alignment, cancellation, the
    subnormal boundary and overflow."""
    m = MANT_BITS[width]
    top = (1 << EXP_BITS[width]) - 1
    a = operand(rng, width)
    b = operand(rng, width)
    if op == "widen":
        if rng.random() < 0.3:
            fraction = max(1, rng.getrandbits(m) >> rng.randrange(m))
            a = pack(rng.getrandbits(1), 0, fraction, width)
        return a, 0
    pick = rng.random()
    if pick < 0.2:
        b = near(rng, a ^ (1 << (width - 1)), width)
    elif pick < 0.4:
        b = with_exponent(rng, width, biased_of(a, width) + rng.randint(-m - 5, m + 5))
    elif pick < 0.55:
        a = with_exponent(rng, width, rng.randrange(3))
        b = with_exponent(rng, width, rng.randrange(3))
    elif pick < 0.7:
        a = with_exponent(rng, width, top - 1 - rng.randrange(3))
        b = with_exponent(rng, width, top - 1 - rng.randrange(m + 3))
        if rng.random() < 0.3:
            a |= (1 << m) - 1
    if op != "add" and rng.random() < 0.1:
        b = a ^ (1 << (width - 1)) if rng.random() < 0.5 else a
    return a, b


def combinations(op, width, rm):
    names = list(WIDTHS) if op == "all" else [op]
    for name in names:
        widths = WIDTHS[name] if width == "all" else [int(width)]
        for w in widths:
            if w not in WIDTHS[name]:
                raise SystemExit(f"{name} has no width {w}")
            modes = range(len(MODES)) if rm == "all" else [int(rm)]
            for mode in modes:
                yield name, w, mode


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--op", required=True, help="add, min, max or widen, or all")
    parser.add_argument("--width", required=True, help="16, 32 or 64, or all")
    parser.add_argument("--rm", required=True, help="rounding mode 0 to 4, or all")
    parser.add_argument("--count", type=int, default=1000,
                        help="operand sets per operation, width and rounding mode")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.op != "all" and args.op not in WIDTHS:
        raise SystemExit(f"unknown op {args.op}")

    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    total = 0
    specials = 0
    out = sys.stdout
    for name, width, mode in combinations(args.op, args.width, args.rm):
        lines = []
        for _ in range(args.count):
            a, b = draw(rng, name, width)
            sf.set_rounding_mode(MODES[mode])
            result, flags = compute(name, width, a, b)
            total += 1
            specials += is_special(a, width) or (name != "widen" and is_special(b, width))
            lines.append(f"{name} {width} {mode} {a:x} {b:x} {result:x} {flags:x}\n")
        try:
            out.writelines(lines)
        except BrokenPipeError:
            return 1
    out.flush()
    pct = 100.0 * specials / max(total, 1)
    print(f"gen_perm_fadd_vectors: {total} sets, {specials} special ({pct:.1f} %)", file=sys.stderr)
    if total and pct < SPECIAL_MIN_PCT:
        print(f"gen_perm_fadd_vectors: special share below {SPECIAL_MIN_PCT} %", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
