#!/usr/bin/env python3
"""Layout results of make pnr, one row per unit."""
import re
import sys
from pathlib import Path

# Results the flow leaves after each step, latest first
STEPS = [("6_final.odb", "finished"), ("5_route.odb", "routed"), ("5_2_route.odb", "detailed route"),
         ("5_1_grt.odb", "global route"),
         ("4_cts.odb", "cts"), ("3_place.odb", "placed"), ("2_floorplan.odb", "floorplan"),
         ("1_synth.odb", "synthesized")]
CORNERS = ["WC", "BC"]

HEADER = re.compile(r"^(\S+) (routed|synthesized), core_clock period (\d+) ps$")
CELLS_HEADER = re.compile(r"^unit\s+cells\s+area \(um2\)$")
CELLS_ROW = re.compile(r"^(\S+)\s+(\d+)\s+(\d+\.\d)$")
DRC = re.compile(r"^Router DRC violations: (\d+)$")
UNROUTED = re.compile(r"^Unrouted nets: (\d+)$")
CORNER = re.compile(r"^Corner (\w+): worst setup slack (-?\d+\.\d) ps, worst hold slack (-?\d+\.\d) ps$")
VERDICT = re.compile(r"^(PASSED|FAILED)$")
ROUTER_ITERATION = re.compile(r"Start (\d+)\w* optimization iteration")
ROUTER_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")


def step_reached(base, unit):
    """Last step a run has finished"""
    results = base / "results" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    for name, step in STEPS:
        if (results / name).exists():
            if name == "5_1_grt.odb":
                return step + router_progress(logs)
            return step
    return "not started"


def router_progress(logs):
    """Violations after the last finished iteration of detailed routing"""
    logs_found = [logs / name for name in ["5_2_route.log", "5_2_route.tmp.log"] if (logs / name).exists()]
    if not logs_found:
        return ""
    iteration = None
    finished = None
    for line in logs_found[0].read_text(errors="replace").splitlines():
        match = ROUTER_ITERATION.search(line)
        if match:
            iteration = int(match.group(1))
        match = ROUTER_VIOLATIONS.search(line)
        if match and iteration is not None:
            finished = (iteration, int(match.group(1)))
    if finished is None:
        return ", detailed route started"
    return f", detailed route at {finished[1]} DRC after iteration {finished[0]}"


def read_report(path, unit):
    """Figures of one routed unit, or the reason they cannot be read."""
    lines = path.read_text().splitlines()
    found = {}
    in_cells = False
    for number, line in enumerate(lines, 1):
        # The worst path in full follows the sign-off lines
        if line.startswith("Startpoint:"):
            break
        if number == 1:
            match = HEADER.match(line)
            if not match or match.group(1) != unit:
                return None, f"line 1 unparsed: {line!r}"
            found["state"] = match.group(2)
            continue
        if CELLS_HEADER.match(line):
            in_cells = True
            continue
        if in_cells:
            match = CELLS_ROW.match(line)
            if not match:
                return None, f"line {number} unparsed in the cell table: {line!r}"
            if match.group(1) == "total":
                found["cells"], found["area"] = int(match.group(2)), float(match.group(3))
                in_cells = False
            continue
        if line.startswith("Router DRC"):
            match = DRC.match(line)
            if not match:
                return None, f"line {number} unparsed: {line!r}"
            found["drc"] = int(match.group(1))
        elif line.startswith("Unrouted"):
            match = UNROUTED.match(line)
            if not match:
                return None, f"line {number} unparsed: {line!r}"
            found["unrouted"] = int(match.group(1))
        elif line.startswith("Corner "):
            match = CORNER.match(line)
            if not match:
                return None, f"line {number} unparsed: {line!r}"
            found[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif line.startswith(("PASSED", "FAILED")):
            match = VERDICT.match(line)
            if not match:
                return None, f"line {number} unparsed: {line!r}"
            found["verdict"] = match.group(1)
    missing = [key for key in ["state", "cells", "drc", "unrouted", "verdict"] + CORNERS if key not in found]
    if missing:
        return None, "no " + ", ".join(missing) + " in the report"
    return found, None


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_table.py <syn build folder> <unit>[:<param>,<value>,...] ...")
    base = Path(sys.argv[1])
    columns = ["unit", "size", "cells", "area (um2)"]
    for corner in CORNERS:
        columns += [f"{corner} setup (ps)", f"{corner} hold (ps)"]
    columns += ["DRC", "unrouted nets", "routed"]
    rows = []
    problems = []
    for argument in sys.argv[2:]:
        unit, _, size = argument.partition(":")
        size = " ".join(size.split(",")) or "full"
        report = base / f"pnr_{unit}.txt"
        if not report.exists():
            reached = step_reached(base, unit)
            rows.append([unit, size] + ["-"] * (len(columns) - 3) + [f"no, {reached}"])
            problems.append(f"{unit}: no report, the run reached: {reached}")
            continue
        found, reason = read_report(report, unit)
        if reason:
            rows.append([unit, size] + ["?"] * (len(columns) - 2))
            problems.append(f"{unit}: {reason}")
            continue
        row = [unit, size, f"{found['cells']:,}", f"{found['area']:.1f}"]
        for corner in CORNERS:
            row += [f"{value:+.1f}" for value in found[corner]]
        routed = found["state"] == "routed"
        row += [str(found["drc"]), str(found["unrouted"]), "yes" if routed else "no"]
        rows.append(row)
        slacks = [value for corner in CORNERS for value in found[corner]]
        if not routed or found["drc"] > 0 or found["unrouted"] > 0 or min(slacks) < 0 or found["verdict"] != "PASSED":
            problems.append(f"{unit}: sign-off checks fail ({found['verdict']})")
    widths = [max(len(str(row[index])) for row in rows + [columns]) for index in range(len(columns))]
    for row in [columns] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    for problem in problems:
        print(problem)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
