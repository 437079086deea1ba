#!/usr/bin/env python3
"""Functional Verilog models of standard cells, written from their Liberty files.

The netlist tests need cell models that both Verilator and Icarus run. The
PDK's own models drive their flops through timing-check delayed nets and UDPs,
which neither simulator evaluates the way the Liberty does, so we build plain
models from the Liberty functions instead. Flops and latches start unknown in
a four-state simulator.
"""

import argparse
import gzip
import re
import sys

TOKEN = re.compile(r'[ \t\r]*(?:(?P<str>"(?:[^"\\]|\\.)*")|(?P<nl>\n)|(?P<punct>[{}();:,])|(?P<word>[^\s{}();:,"]+))')


def fail(message):
    print(f"cell_models: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return text.replace("\\\n", " ")


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def children(self, kind):
        return [group for group in self.groups if group.kind == kind]


def parse(text, path):
    # A simple attribute ends at its semicolon or, where that is left out, at
    # the end of its line; newlines matter nowhere else
    tokens = []
    for m in TOKEN.finditer(text):
        if not m.lastgroup:
            continue
        if m.lastgroup == "nl":
            if tokens and tokens[-1][0] != "nl":
                tokens.append(("nl", "\n"))
            continue
        tokens.append((m.lastgroup, m.group(m.lastgroup)))
    root = Group("root", [])
    stack = [root]
    i = 0
    while i < len(tokens):
        kind, value = tokens[i]
        if kind == "punct" and value == "}":
            stack.pop()
            i += 1
            if not stack:
                fail(f"{path}: unbalanced braces")
            continue
        if kind == "nl" or (kind == "punct" and value == ";"):
            i += 1
            continue
        name = value
        if i + 1 >= len(tokens):
            break
        kind2, value2 = tokens[i + 1]
        if kind2 == "nl":
            fail(f"{path}: cannot parse near '{name}'")
        if value2 == ":":
            j = i + 2
            parts = []
            while j < len(tokens) and tokens[j][1] not in (";", "}", "\n"):
                parts.append(tokens[j][1])
                j += 1
            stack[-1].attrs[name] = " ".join(parts).strip('"')
            i = j
            continue
        if value2 == "(":
            j = i + 2
            args = []
            while j < len(tokens) and tokens[j][1] != ")":
                if tokens[j][1] not in (",", "\n"):
                    args.append(tokens[j][1].strip('"'))
                j += 1
            j += 1
            while j < len(tokens) and tokens[j][0] == "nl":
                j += 1
            if j < len(tokens) and tokens[j][1] == "{":
                group = Group(name, args)
                stack[-1].groups.append(group)
                stack.append(group)
                i = j + 1
            else:
                i = j
            continue
        fail(f"{path}: cannot parse near '{name} {value2}'")
    return root


EXPR_TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!'*&+|^()])")


def to_verilog(expr, names, cell):
    """Liberty boolean function to a Verilog expression (juxtaposition is AND)."""
    tokens = []
    pos = 0
    expr = expr.strip()
    while pos < len(expr):
        m = EXPR_TOKEN.match(expr, pos)
        if not m:
            fail(f"{cell}: unparsed function '{expr}'")
        tokens.append(m.group(1))
        pos = m.end()
        while pos < len(expr) and expr[pos].isspace():
            pos += 1

    index = 0

    def peek():
        return tokens[index] if index < len(tokens) else None

    def take():
        nonlocal index
        index += 1
        return tokens[index - 1]

    def primary():
        token = take()
        if token == "!":
            return f"~{primary()}"
        if token == "(":
            inner = orexpr()
            if take() != ")":
                fail(f"{cell}: unbalanced parentheses in '{expr}'")
            term = f"({inner})"
        elif token in ("0", "1"):
            term = f"1'b{token}"
        elif token in names:
            term = token
        else:
            fail(f"{cell}: unknown name '{token}' in '{expr}'")
        while peek() == "'":
            take()
            term = f"~{term}"
        return term

    def xorexpr():
        terms = [primary()]
        while peek() == "^":
            take()
            terms.append(primary())
        return " ^ ".join(terms)

    def andexpr():
        terms = [xorexpr()]
        while peek() is not None and peek() not in ("+", "|", ")"):
            if peek() in ("*", "&"):
                take()
            terms.append(xorexpr())
        return " & ".join(terms)

    def orexpr():
        terms = [andexpr()]
        while peek() in ("+", "|"):
            take()
            terms.append(andexpr())
        return " | ".join(terms)

    result = orexpr()
    if index != len(tokens):
        fail(f"{cell}: trailing text in '{expr}'")
    return result


def clear_preset_value(code):
    return {"L": "1'b0", "H": "1'b1", "X": "1'bx", "N": None, "T": None}.get(code)


def model(cell):
    name = cell.args[0]
    pins = cell.children("pin")
    inputs = [p.args[0] for p in pins if p.attrs.get("direction") == "input"]
    outputs = [p for p in pins if p.attrs.get("direction") == "output"]
    if not outputs:
        return None
    for pin in outputs:
        if "function" not in pin.attrs and "three_state" not in pin.attrs:
            return None

    lines = [f"module {name} ({', '.join(inputs + [p.args[0] for p in outputs])});"]
    lines += [f"  input {pin};" for pin in inputs]
    lines += [f"  output {pin.args[0]};" for pin in outputs]
    names = set(inputs)

    for ff in cell.children("ff"):
        q, qn = ff.args
        names |= {q, qn}
        clock = to_verilog(ff.attrs["clocked_on"], names, name)
        data = to_verilog(ff.attrs["next_state"], names, name)
        lines += [f"  reg {q}, {qn};", f"  wire {q}_clock = {clock};"]
        events = [f"posedge {q}_clock"]
        body = []
        clear = ff.attrs.get("clear")
        preset = ff.attrs.get("preset")
        if clear:
            lines.append(f"  wire {q}_clear = {to_verilog(clear, names, name)};")
            events.append(f"posedge {q}_clear")
        if preset:
            lines.append(f"  wire {q}_preset = {to_verilog(preset, names, name)};")
            events.append(f"posedge {q}_preset")
        if clear and preset:
            var1 = clear_preset_value(ff.attrs.get("clear_preset_var1", "X"))
            var2 = clear_preset_value(ff.attrs.get("clear_preset_var2", "X"))
            if var1 is None or var2 is None:
                fail(f"{name}: unsupported clear_preset_var")
            body.append(f"if ({q}_clear && {q}_preset) begin {q} <= {var1}; {qn} <= {var2}; end else")
        if clear:
            body.append(f"if ({q}_clear) begin {q} <= 1'b0; {qn} <= 1'b1; end else")
        if preset:
            body.append(f"if ({q}_preset) begin {q} <= 1'b1; {qn} <= 1'b0; end else")
        body.append(f"begin {q} <= {data}; {qn} <= ~({data}); end")
        lines.append(f"  always @({' or '.join(events)})")
        lines += [f"    {line}" for line in body]

    for latch in cell.children("latch"):
        q, qn = latch.args
        names |= {q, qn}
        if latch.attrs.get("clear") or latch.attrs.get("preset"):
            fail(f"{name}: latch with clear or preset is not modelled")
        enable = to_verilog(latch.attrs["enable"], names, name)
        data = to_verilog(latch.attrs["data_in"], names, name)
        lines += [f"  reg {q}, {qn};",
                  f"  always @(*) if ({enable}) begin {q} = {data}; {qn} = ~({data}); end"]

    if cell.children("statetable"):
        fail(f"{name}: statetable cells are not modelled")

    for pin in outputs:
        if "three_state" in pin.attrs:
            fail(f"{name}: three-state outputs are not modelled")
        lines.append(f"  assign {pin.args[0]} = {to_verilog(pin.attrs['function'], names, name)};")
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("liberty", nargs="+", help="Liberty files, plain or gzipped")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    models = {}
    for path in args.liberty:
        root = parse(read_text(path), path)
        for library in root.children("library"):
            for cell in library.children("cell"):
                text = model(cell)
                if text is not None:
                    models.setdefault(cell.args[0], text)
    if not models:
        fail("no cell models written")
    with open(args.out, "w") as handle:
        handle.write("// Generated by syn/cell_models.py from the cell Liberty files; do not edit\n")
        handle.write("`timescale 1ns/1ps\n")
        for name in sorted(models):
            handle.write(models[name] + "\n\n")
    print(f"cell_models: {len(models)} cells written to {args.out}")


if __name__ == "__main__":
    main()
