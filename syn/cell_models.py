#!/usr/bin/env python3
"""Functional Verilog models of standard cells, written from their Liberty files.

The netlist tests need cell models that both Verilator and Icarus run. The
PDK's own models drive their flops through timing-check delayed nets and UDPs,
which neither simulator evaluates the way the Liberty does, so we build plain
models from the Liberty functions instead. Flops and latches start unknown in
a four-state simulator.

With --inline the script writes a netlist with every cell instance replaced by
the cell's function in place, for simulators that inline small modules slowly.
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


class Model:
    """A cell's pins, outputs and state variables as Verilog expressions of its pin and state names."""

    def __init__(self, name, inputs, outputs, states):
        self.name = name
        self.inputs = inputs
        self.outputs = outputs
        self.states = states


def describe(cell):
    name = cell.args[0]
    pins = cell.children("pin")
    inputs = [p.args[0] for p in pins if p.attrs.get("direction") == "input"]
    outputs = [p for p in pins if p.attrs.get("direction") == "output"]
    if not outputs:
        return None
    for pin in outputs:
        if "function" not in pin.attrs and "three_state" not in pin.attrs:
            return None
        if "three_state" in pin.attrs:
            fail(f"{name}: three-state outputs are not modelled")
    if cell.children("statetable"):
        fail(f"{name}: statetable cells are not modelled")

    names = set(inputs)
    for group in cell.children("ff") + cell.children("latch"):
        names |= set(group.args)
    used = " ".join(pin.attrs["function"] for pin in outputs)

    states = []
    for ff in cell.children("ff"):
        clock = to_verilog(ff.attrs["clocked_on"], names, name)
        data = to_verilog(ff.attrs["next_state"], names, name)
        clear = ff.attrs.get("clear")
        preset = ff.attrs.get("preset")
        both = (clear_preset_value(ff.attrs.get("clear_preset_var1", "X")),
                clear_preset_value(ff.attrs.get("clear_preset_var2", "X")))
        # Each state variable gets a plain if-else chain on its own edge
        # signals, so Yosys and Verilator read it as a flop with asynchronous
        # clear and preset. With both asserted the Liberty value decides
        # which of the two comes first.
        for index, (state, on_clear, on_preset, value) in enumerate((
                (ff.args[0], "1'b0", "1'b1", data),
                (ff.args[1], "1'b1", "1'b0", f"~({data})"))):
            if not re.search(rf"\b{state}\b", used):
                continue
            controls = []
            if clear:
                controls.append((to_verilog(clear, names, name), on_clear))
            if preset:
                controls.append((to_verilog(preset, names, name), on_preset))
            if clear and preset:
                if both[index] is None or both[index] == "1'bx":
                    fail(f"{name}: unsupported clear_preset_var")
                if both[index] != controls[0][1]:
                    controls.reverse()
            states.append({"name": state, "kind": "ff", "clock": clock, "controls": controls, "value": value})

    for latch in cell.children("latch"):
        if latch.attrs.get("clear") or latch.attrs.get("preset"):
            fail(f"{name}: latch with clear or preset is not modelled")
        enable = to_verilog(latch.attrs["enable"], names, name)
        data = to_verilog(latch.attrs["data_in"], names, name)
        for state, value in ((latch.args[0], data), (latch.args[1], f"~({data})")):
            if re.search(rf"\b{state}\b", used):
                states.append({"name": state, "kind": "latch", "enable": enable, "value": value})

    functions = [(pin.args[0], to_verilog(pin.attrs["function"], names, name)) for pin in outputs]
    return Model(name, inputs, functions, states)


def module_text(model):
    lines = [f"module {model.name} ({', '.join(model.inputs + [pin for pin, _ in model.outputs])});"]
    lines += [f"  input {pin};" for pin in model.inputs]
    lines += [f"  output {pin};" for pin, _ in model.outputs]
    for state in model.states:
        name = state["name"]
        lines.append(f"  reg {name};")
        if state["kind"] == "latch":
            lines.append(f"  always @(*) if ({state['enable']}) {name} = {state['value']};")
            continue
        lines.append(f"  wire {name}_clock = {state['clock']};")
        events = [f"posedge {name}_clock"]
        for index, (control, _) in enumerate(state["controls"]):
            lines.append(f"  wire {name}_async{index} = {control};")
            events.append(f"posedge {name}_async{index}")
        lines.append(f"  always @({' or '.join(events)})")
        for index, (_, level) in enumerate(state["controls"]):
            lines.append(f"    if ({name}_async{index}) {name} <= {level}; else")
        lines.append(f"    {name} <= {state['value']};")
    lines += [f"  assign {pin} = {function};" for pin, function in model.outputs]
    lines.append("endmodule")
    return "\n".join(lines)


def read_models(paths):
    models = {}
    for path in paths:
        root = parse(read_text(path), path)
        for library in root.children("library"):
            for cell in library.children("cell"):
                model = describe(cell)
                if model is not None:
                    models.setdefault(model.name, model)
    if not models:
        fail("no cell models found")
    return models


NAME = re.compile(r"(?<![\w'$\\])[A-Za-z_][A-Za-z0-9_]*")
INSTANCE = re.compile(r"^[ \t]*([A-Za-z_][A-Za-z0-9_]*)[ \t]+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(", re.M)
CONSTANT = re.compile(r"^1'[bh]([01])$")
PIN = re.compile(r"\.([A-Za-z_][A-Za-z0-9_]*)\s*\(")


def substitute(expression, mapping):
    return NAME.sub(lambda m: mapping.get(m.group(0), m.group(0)), expression)


def connections(text, pos, where):
    """The .PIN(expression) list of one instance from pos, and the end of its statement."""
    pins = {}
    length = len(text)
    while True:
        while pos < length and text[pos] in " \t\r\n,":
            pos += 1
        if text.startswith(");", pos):
            return pins, pos + 2
        m = PIN.match(text, pos)
        if not m:
            fail(f"{where}: cannot read the connections near '{text[pos:pos + 60]}'")
        pos = m.end()
        begin = pos
        depth = 0
        while True:
            if pos >= length:
                fail(f"{where}: connection list not closed")
            char = text[pos]
            if char == "\\":
                while pos < length and not text[pos].isspace():
                    pos += 1
                continue
            if char == "(" or char == "{":
                depth += 1
            elif char == ")" or char == "}":
                if depth == 0 and char == ")":
                    break
                depth -= 1
            pos += 1
        # An escaped name ends at white space, so keep one after it
        expression = text[begin:pos].strip()
        if re.search(r"\\\S+$", expression):
            expression += " "
        pins[m.group(1)] = expression
        pos += 1


def edge(control, pins, constants, where):
    """The event of a control that is a pin or an inverted pin, or None where it is held inactive."""
    m = re.fullmatch(r"(~?)([A-Za-z_][A-Za-z0-9_]*)", control)
    if not m or m.group(2) not in pins:
        fail(f"{where}: control '{control}' is neither a pin nor an inverted pin")
    inverted = m.group(1) == "~"
    net = pins[m.group(2)]
    literal = CONSTANT.match(net.strip())
    value = literal.group(1) if literal else constants.get(net)
    if value is not None:
        if (value == "1") != inverted:
            fail(f"{where}: control '{control}' is held active")
        return None, None
    return ("negedge" if inverted else "posedge") + f" {net}", (f"~{net}" if inverted else net)


def inline_instance(model, instance, pins, constants, where):
    for pin in model.inputs:
        if not pins.get(pin):
            fail(f"{where}: input {pin} not connected")
    mapping = {pin: f"({pins[pin]})" for pin in model.inputs}
    base = instance[1:].rstrip() if instance.startswith("\\") else instance
    for state in model.states:
        mapping[state["name"]] = f"\\{base}.{state['name']} "
    lines = []
    for state in model.states:
        name = mapping[state["name"]]
        value = substitute(state["value"], mapping)
        lines.append(f"  reg {name};")
        if state["kind"] == "latch":
            lines.append(f"  always @(*) if ({substitute(state['enable'], mapping)}) {name} = {value};")
            continue
        clock, _ = edge(state["clock"], pins, constants, where)
        if clock is None:
            fail(f"{where}: clock held constant")
        events = [clock]
        branches = []
        for control, level in state["controls"]:
            event, active = edge(control, pins, constants, where)
            if event:
                events.append(event)
                branches.append(f"if ({active}) {name} <= {level}; else ")
        lines.append(f"  always @({' or '.join(events)}) {''.join(branches)}{name} <= {value};")
    for pin, function in model.outputs:
        if pins.get(pin):
            lines.append(f"  assign {pins[pin]} = {substitute(function, mapping)};")
    return lines


def inline_netlist(models, path, out):
    """Write the netlist with every cell instance replaced by the cell's function."""
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"^[ \t]*\(\*.*\*\)[ \t]*\n", "", text, flags=re.M)
    count = 0
    with open(out, "w") as handle:
        handle.write("// Generated by syn/cell_models.py from a netlist and the cell Liberty files; do not edit\n")
        handle.write("`timescale 1ns/1ps\n")
        position = 0
        for chunk in re.finditer(r"^module\b.*?^endmodule\b", text, re.M | re.S):
            handle.write(text[position:chunk.start()])
            body = chunk.group(0)
            found = []
            constants = {}
            for m in INSTANCE.finditer(body):
                model = models.get(m.group(1))
                if model is None:
                    continue
                where = f"{path}: {m.group(1)} {m.group(2).strip()}"
                pins, end = connections(body, m.end(), where)
                found.append((m.start(), end, model, m.group(2), pins, where))
                if not model.inputs and not model.states:
                    for pin, function in model.outputs:
                        value = CONSTANT.match(function)
                        if value and pins.get(pin):
                            constants[pins[pin]] = value.group(1)
            at = 0
            for begin, end, model, instance, pins, where in found:
                handle.write(body[at:begin])
                handle.write("\n".join(inline_instance(model, instance, pins, constants, where)))
                at = end
                count += 1
            handle.write(body[at:])
            position = chunk.end()
        handle.write(text[position:])
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("liberty", nargs="+", help="Liberty files, plain or gzipped")
    parser.add_argument("--out", required=True)
    parser.add_argument("--inline", metavar="NETLIST",
                        help="write this netlist with its cells replaced by their functions instead of the models")
    args = parser.parse_args()

    models = read_models(args.liberty)
    if args.inline:
        count = inline_netlist(models, args.inline, args.out)
        if count == 0:
            fail(f"no cell instances found in {args.inline}")
        print(f"cell_models: {count} cell instances of {args.inline} written to {args.out}")
        return
    with open(args.out, "w") as handle:
        handle.write("// Generated by syn/cell_models.py from the cell Liberty files; do not edit\n")
        handle.write("`timescale 1ns/1ps\n")
        for name in sorted(models):
            handle.write(module_text(models[name]) + "\n\n")
    print(f"cell_models: {len(models)} cells written to {args.out}")


if __name__ == "__main__":
    main()
