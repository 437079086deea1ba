#!/usr/bin/env python3
"""Turn a Spike commit log into the replay file read by tb_top (+test=spike).

Each vector instruction and vector CSR access becomes an "I" line with the
rs1 and rs2 values implied by the scalar register writes logged before it,
followed by what Spike logged for it:

  I <insn> <rs1> <rs2> <frm>    instruction to issue, hex fields
  V <reg> <value>               vector register written, VLEN bits
  C <csr> <value>               vector CSR written (number in hex)
  X <value>                     scalar result (rd of vset*, csrr, vmv.x.s, vfmv.f.s)
  W <addr> <bytes> <value>      memory written by a vector store
  S <addr> <bytes> <value>      memory written by a scalar store
  F <before> <after> <logged>   fflags around the instruction; Spike writes
                                fflags (logged 1) exactly when it raised a flag
"""

import argparse
import re
import sys

LINE = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
VECTOR_CSRS = {0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22}
VECTOR_WIDTHS = {0, 5, 6, 7}


def is_vector(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 0x7
    if opcode == 0x57:
        return True
    if opcode in (0x07, 0x27):
        return funct3 in VECTOR_WIDTHS
    if opcode == 0x73 and funct3 not in (0, 4):
        return (insn >> 20) in VECTOR_CSRS
    return False


def parse_effects(text):
    """Register, CSR and memory writes logged after the instruction bits."""
    tokens = text.split()
    effects = []
    k = 0
    while k < len(tokens):
        name = tokens[k]
        if name == "mem":
            addr = int(tokens[k + 1], 16)
            if k + 2 < len(tokens) and tokens[k + 2].startswith("0x"):
                digits = tokens[k + 2][2:]
                effects.append(("mem", addr, len(digits) // 2, int(digits, 16)))
                k += 3
            else:
                k += 2
        elif re.fullmatch(r"[xfv]\d+", name) and k + 1 < len(tokens):
            effects.append((name[0], int(name[1:]), tokens[k + 1][2:]))
            k += 2
        elif re.fullmatch(r"c\d+_\w+", name) and k + 1 < len(tokens):
            effects.append(("c", int(name[1:].split("_")[0]), int(tokens[k + 1], 16)))
            k += 2
        else:
            k += 1
    return effects


def convert(log, out):
    xregs = [0] * 32
    fregs = [0] * 32
    frm = 0
    fflags = 0
    count = 0
    for line in log:
        match = LINE.match(line.strip())
        if not match:
            continue
        insn_text = match.group(2)
        insn = int(insn_text, 16)
        effects = parse_effects(match.group(3))
        vector = len(insn_text) == 8 and is_vector(insn)

        if vector:
            rs1 = (insn >> 15) & 31
            rs2 = (insn >> 20) & 31
            opfvf = (insn & 0x7F) == 0x57 and ((insn >> 12) & 7) == 5
            rs1_value = fregs[rs1] if opfvf else xregs[rs1]
            out.write(f"I {insn:08x} {rs1_value:016x} {xregs[rs2]:016x} {frm:x}\n")
            count += 1
        before = fflags
        logged = 0

        for effect in effects:
            kind = effect[0]
            if kind == "x":
                value = int(effect[2], 16)
                if effect[1] != 0:
                    xregs[effect[1]] = value
                if vector:
                    out.write(f"X {value:016x}\n")
            elif kind == "f":
                value = int(effect[2], 16)
                fregs[effect[1]] = value
                if vector:
                    out.write(f"X {value:016x}\n")
            elif kind == "v" and vector:
                out.write(f"V {effect[1]} {effect[2]}\n")
            elif kind == "c":
                number, value = effect[1], effect[2]
                if number == 0x001:
                    fflags = value & 0x1F
                    logged = 1
                elif number == 0x002:
                    frm = value & 7
                elif number == 0x003:
                    frm = (value >> 5) & 7
                    fflags = value & 0x1F
                elif vector and number in VECTOR_CSRS:
                    out.write(f"C {number:03x} {value:016x}\n")
            elif kind == "mem":
                _, addr, size, value = effect
                out.write(f"{'W' if vector else 'S'} {addr:012x} {size} {value:016x}\n")
        if vector:
            out.write(f"F {before:x} {fflags:x} {logged}\n")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", help="Spike --log-commits output")
    parser.add_argument("replay", help="replay file to write")
    args = parser.parse_args()
    with open(args.log, errors="replace") as log, open(args.replay, "w") as out:
        count = convert(log, out)
    if count == 0:
        sys.exit(f"{args.log}: no vector instruction found")
    print(f"{args.replay}: {count} vector instructions")


if __name__ == "__main__":
    main()
