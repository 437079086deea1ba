#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the tests of a test list"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from fnmatch import fnmatch
from pathlib import Path

UNITS = ["mvu_issue", "mvu_seq", "mvu_vrf", "mvu_ialu", "mvu_imul", "mvu_fma",
         "mvu_fdiv", "mvu_perm", "mvu_lsu_addr", "mvu_lsu_data"]
TARGET = 90.0
EXCLUDE_FILE = Path("dv/coverage_exclude.txt")
RESET_HOOK = "dv/tb_coverage_reset.sv"

# Verilator's block splitting moves the line counters of an always block
# whose statements are independent into a block of their own. That block
# reads no signal, so Verilator runs it once at time 0 as an initial block,
# and the reset clear drops its counts although the block runs every cycle.
# We build with -fno-split to keep every block whole.
BUILD_OPTIONS = "--coverage-line --coverage-user -fno-split +define+MVU_COVERAGE"

# Phases of Verilator's evaluation loop, named by the suffix of their
# functions in the generated C++
FIRST_PHASES = ("___eval_static", "___eval_initial", "___eval_stl")
CYCLE_PHASES = ("___eval_ico", "___eval_act", "___eval_inact", "___eval_nba", "___eval_obs",
                "___eval_react", "___eval_postponed", "___eval_sample")


def unit_of(path):
    stem = Path(path).stem
    if stem.startswith(("mvu_lsu_load", "mvu_lsu_store")):
        return "mvu_lsu_data"
    best = ""
    for unit in UNITS:
        if (stem == unit or stem.startswith(unit + "_")) and len(unit) > len(best):
            best = unit
    return best or "shared"


def line_set(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(dat):
    return read_points_text(dat, dat.read_text().splitlines())


def read_points_text(dat, texts):
    # Points of every instance of a module fold into one, so a source line
    # counts as reached when any instance reached it
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in texts:
        text = text.rstrip("\n")
        if text.startswith("#") or not text.strip():
            continue
        match = pattern.match(text)
        if not match:
            sys.exit(f"coverage: unparsed line in {dat}: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        # Bins of a covergroup share its line and column, so they keep their
        # names, which hold no instance path
        name = fields.get("h", "") if fields.get("t") == "covergroup" else ""
        key = (fields["f"], int(fields["l"]), fields.get("t", ""), fields.get("o", ""),
               fields.get("n", ""), name)
        if key in points:
            points[key]["count"] += int(match.group(2))
        else:
            points[key] = {
                "file": fields["f"], "line": int(fields["l"]), "type": fields.get("t", ""),
                "kind": fields.get("o", ""), "lines": line_set(fields.get("S", "")),
                "module": fields.get("page", "").partition("/")[2],
                "bin": name, "bin_type": fields.get("bin_type", ""),
                "count": int(match.group(2)),
            }
    return list(points.values())


def read_exclusions():
    # <file pattern> | <point kinds or *> | <text> | <reason>
    exclusions = []
    for number, text in enumerate(EXCLUDE_FILE.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 4 or not all(parts):
            sys.exit(f"coverage: unparsed exclusion at {EXCLUDE_FILE} line {number}")
        kinds = None if parts[1] == "*" else {kind.strip() for kind in parts[1].split(",")}
        exclusions.append({"file": parts[0], "kinds": kinds, "text": parts[2],
                           "where": number, "used": 0, "reached": 0})
    return exclusions


def uninstrumented(text):
    # Functions and labelled generate blocks named by a rule are left out at
    # build time, not only from the figures
    return text.startswith("function") or re.search(r"\bbegin\s*:\s*\w+\s*$", text) is not None


def spans(source, text):
    # Lines holding the text, each stretched to its endfunction or `endif
    # when the text opens a function or a conditional block, or to the end
    # matching its begin when it opens a labelled block
    found = set()
    for index, line in enumerate(source):
        if text not in line:
            continue
        end = index
        if text.startswith("function") or text.startswith("`"):
            closing = "endfunction" if text.startswith("function") else "`endif"
            while end + 1 < len(source) and not source[end].strip().startswith(closing):
                end += 1
        elif uninstrumented(text):
            depth = 0
            for end in range(index, len(source)):
                code = source[end].split("//")[0]
                depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                if depth <= 0:
                    break
        found.update(range(index + 1, end + 2))
    return found


def build_exclusions():
    # Functions and blocks named by an exclusion are left uninstrumented,
    # because code copied to many bit positions otherwise keeps a counter
    # in every copy, which Verilator can neither fold nor drop
    config = []
    for exclusion in read_exclusions():
        if not uninstrumented(exclusion["text"]):
            continue
        for file in sorted(Path("rtl").glob("*.sv")):
            if not fnmatch(str(file), exclusion["file"]):
                continue
            lines = sorted(spans(file.read_text().splitlines(), exclusion["text"]))
            for first in [line for line in lines if line - 1 not in lines]:
                last = first
                while last + 1 in lines:
                    last += 1
                config.append(f'coverage_off -file "{file}" -lines {first}-{last}')
    return config


def apply_exclusions(points, exclusions):
    # A point is left out when it spans a matching line, or when it spans
    # none (an empty else) and sits on one
    sources = {}
    matched = {}
    for point in points:
        if point["type"] not in ("line", "branch"):
            continue
        if point["file"] not in sources:
            sources[point["file"]] = Path(point["file"]).read_text().splitlines()
        for exclusion in exclusions:
            if not fnmatch(point["file"], exclusion["file"]):
                continue
            if exclusion["kinds"] is not None and point["kind"] not in exclusion["kinds"]:
                continue
            key = (point["file"], exclusion["text"])
            if key not in matched:
                matched[key] = spans(sources[point["file"]], exclusion["text"])
            if (point["lines"] or {point["line"]}) & matched[key]:
                point["excluded"] = True
                exclusion["used"] += 1
                exclusion["reached"] += point["count"] > 0


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{percent(hit, total):5.1f}% {hit}/{total}" if total else "no points"


def figures(points):
    # A source line is covered when any line or branch point spanning it was
    # reached, so an arm never taken leaves its own lines uncovered, while an
    # untaken alternative of a ?: shows only in the branch figure
    line_state = {}
    branches = [0, 0]
    for point in points:
        if point["type"] not in ("line", "branch") or point.get("excluded"):
            continue
        for number in point["lines"]:
            key = (point["file"], number)
            line_state[key] = line_state.get(key, False) or point["count"] > 0
        # Verilator files the arms of if-else-if chains and case items as
        # line points, so every point but a plain block counts as a branch
        if point["type"] == "branch" or point["kind"] != "block":
            branches[0] += point["count"] > 0
            branches[1] += 1
    lines = [sum(line_state.values()), len(line_state)]
    return lines, branches


def report(points, exclusions):
    failed = []
    present = set()
    rtl = [point for point in points if re.fullmatch(r"rtl/[^/]+\.sv", point["file"])]
    apply_exclusions(rtl, exclusions)
    # A rule applied at build leaves no points behind, so it only has to find
    # its text
    for exclusion in exclusions:
        if uninstrumented(exclusion["text"]):
            exclusion["used"] = sum(len(spans(file.read_text().splitlines(), exclusion["text"]))
                                    for file in Path("rtl").glob("*.sv")
                                    if fnmatch(str(file), exclusion["file"]))
        if not exclusion["used"]:
            failed.append(f"exclusion at {EXCLUDE_FILE} line {exclusion['where']} matches nothing")

    by_unit = defaultdict(list)
    by_file = defaultdict(list)
    for point in rtl:
        by_unit[unit_of(point["file"])].append(point)
        by_file[point["file"]].append(point)

    print(f"\n{'unit':<14} {'lines':>17} {'branches':>17}")
    for name in UNITS + ["shared", "block"]:
        lines, branches = figures(rtl if name == "block" else by_unit[name])
        line_pct, branch_pct = percent(*lines), percent(*branches)
        print(f"{name:<14} {line_pct:6.1f}% {lines[0]:>4}/{lines[1]:<5} "
              f"{branch_pct:6.1f}% {branches[0]:>4}/{branches[1]:<5}")
        if not lines[1]:
            failed.append(f"{name}: no coverage data")
            continue
        present.add(name)
        if line_pct < TARGET or branch_pct < TARGET:
            failed.append(f"{name}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")

    print(f"\nfiles below {TARGET:.0f}%:")
    for file in sorted(by_file):
        lines, branches = figures(by_file[file])
        if (lines[1] and percent(*lines) < TARGET) or (branches[1] and percent(*branches) < TARGET):
            print(f"  {file:<34} lines {shown(*lines)}, branches {shown(*branches)}")
            missed = defaultdict(int)
            for point in by_file[file]:
                if point["type"] in ("line", "branch") and not point.get("excluded") and not point["count"]:
                    missed[point["kind"]] += 1
            print(f"  {'':<34} missed: " + ", ".join(f"{missed[kind]} {kind}" for kind in sorted(missed)))

    # Cover properties and covergroup bins. Ignore and default bins are no
    # goal, and an illegal bin fails when it is hit. The reset hook's points
    # are checked in each data file instead.
    points = [point for point in points if point["file"] != RESET_HOOK]
    properties = [point for point in points if point["type"] == "user"]
    bins = [point for point in points if point["type"] == "covergroup" and not point["bin_type"]]
    illegal = [point for point in points
               if point["type"] == "covergroup" and point["bin_type"] == "illegal" and point["count"]]
    unknown = {point["bin_type"] for point in points if point["type"] == "covergroup"} - {
        "", "ignore", "illegal", "default"}
    for kind in sorted(unknown):
        failed.append(f"covergroup bins of unknown kind {kind}")
    for title, covers, name in (("cover properties", properties, lambda point: f"{point['module']}.{point['kind']}"),
                                ("covergroup bins", bins, lambda point: point["bin"])):
        present.update(name(point) for point in covers)
        missed = [point for point in covers if point["count"] == 0]
        print(f"\n{title}: {len(covers) - len(missed)} of {len(covers)} reached")
        for point in sorted(missed, key=lambda point: (point["file"], point["line"], point["bin"])):
            print(f"  not reached: {name(point)} ({point['file']}:{point['line']})")
            failed.append(f"{name(point)} not reached")
    for point in illegal:
        print(f"  illegal bin hit {point['count']} times: {point['bin']} ({point['file']}:{point['line']})")
        failed.append(f"illegal bin {point['bin']} hit")

    print(f"\nexcluded points by line of {EXCLUDE_FILE}:")
    for exclusion in exclusions:
        if uninstrumented(exclusion["text"]):
            print(f"  line {exclusion['where']:>2}: {exclusion['used']:>3} source lines left uninstrumented")
        else:
            print(f"  line {exclusion['where']:>2}: {exclusion['used']:>3} points, "
                  f"{exclusion['reached']} reached")
    return failed, present


def check_reset_start(data):
    # The reset hook's cover property and bin are hit at every clock edge of
    # the first reset and never after it. A count shows that the counters
    # were not cleared when that reset ended, and a missing point shows a
    # bench without the hook, so both fail. The reference-model benches hold
    # no point at all, which needs no hook.
    failed = []
    empty = 0
    for dat in data:
        counts = {}
        points = 0
        with dat.open(errors="replace") as text:
            for line in text:
                points += line.startswith("C '")
                if f"\x01f\x02{RESET_HOOK}\x01" in line:
                    point = read_points_text(dat, [line])[0]
                    counts[point["type"]] = counts.get(point["type"], 0) + point["count"]
        if not points:
            empty += 1
            continue
        for kind in ("user", "covergroup"):
            if kind not in counts:
                failed.append(f"{dat.stem}: no {kind} point of the reset hook in its data")
            elif counts[kind]:
                failed.append(f"{dat.stem}: {kind} point of the reset hook hit {counts[kind]} times, "
                              "so its counts include the first reset")
    print(f"reset hook: {len(data) - empty} data files checked, {empty} without points, "
          f"{len(failed)} failures")
    return failed


def read_cpp(folder):
    # The points and increments of every coverage counter in the generated
    # C++ of a bench, with the calls between its functions. A counter is
    # either the bench's own (vlSymsp) or one of a module class (vlSelf).
    counters = defaultdict(list)
    increments = defaultdict(set)
    calls = defaultdict(set)
    coroutines = set()
    unparsed = 0
    insert = re.compile(r'__vlCoverInsert\((vlSelf|vlSymsp)->__Vcoverage \+ (\d+), \w+, \w+, '
                        r'"([^"]*)", (\d+), (\d+), "[^"]*", "v_(\w+)/[^"]*", "([^"]*)", "([^"]*)"')
    increment = re.compile(r"\b(vlSelf|vlSymsp)->__Vcoverage\[(\d+)\]")
    for cpp in sorted(folder.glob("*.cpp")):
        function, owner = "", ""
        with cpp.open(errors="replace") as source:
            for text in source:
                if not text[:1].isspace() and text.rstrip().endswith("{") and "(" in text:
                    function = re.search(r"([\w:~]+)\(", text).group(1)
                    match = re.search(r"\((\w+)\* (?:__restrict )?vlSelf\b", text)
                    owner = match.group(1) if match else ""
                    calls.setdefault(function, set())
                    if "VlCoroutine " in text.split("(")[0]:
                        coroutines.add(function)
                    continue
                if text.startswith("}"):
                    function, owner = "", ""
                    continue
                if "__Vcoverage" in text:
                    match = insert.search(text)
                    if match:
                        key = (owner if match.group(1) == "vlSelf" else "", int(match.group(2)))
                        counters[key].append({
                            "file": match.group(3), "line": int(match.group(4)),
                            "column": int(match.group(5)), "type": match.group(6),
                            "kind": match.group(7), "lines": line_set(match.group(8)), "count": 0})
                        continue
                    matches = list(increment.finditer(text))
                    unparsed += "__vlCoverInsert(" in text or text.count("__Vcoverage[") != len(matches)
                    for match in matches:
                        key = (owner if match.group(1) == "vlSelf" else "", int(match.group(2)))
                        increments[key].add(function)
                if function and "(" in text:
                    calls[function].update(re.findall(r"\b(\w+)\(", text))
    return counters, increments, calls, coroutines, unparsed


def reached_from(roots, calls):
    found = set(roots)
    pending = list(roots)
    while pending:
        for callee in calls.get(pending.pop(), ()):
            if callee in calls and callee not in found:
                found.add(callee)
                pending.append(callee)
    return found


def first_phase_points(folder):
    # Points whose counters are incremented only in code that runs before
    # the first cycle, in the static, initial and settle phases and what
    # they call, and points with an increment in a function that no phase
    # calls. A coroutine started before the first cycle resumes in later
    # ones, so it counts as cycle code.
    counters, increments, calls, coroutines, unparsed = read_cpp(folder)
    cycle = reached_from([name for name in calls if name.endswith(CYCLE_PHASES)] + sorted(coroutines),
                         calls)
    first = reached_from([name for name in calls if name.endswith(FIRST_PHASES)], calls) - cycle
    points = {}
    phases = defaultdict(set)
    for key, functions in increments.items():
        for point in counters.get(key, ()):
            name = (point["file"], point["line"], point["column"], point["type"], point["kind"])
            points[name] = point
            phases[name].update("cycle" if function in cycle else "first" if function in first
                                else "none" for function in functions)
    first_only = [points[name] for name in points if phases[name] == {"first"}]
    unplaced = [points[name] for name in points if "none" in phases[name]]
    return first_only, unplaced, unparsed


def counted(points, exclusions):
    # Points of the RTL that no exclusion takes, without touching the
    # exclusions' own tallies
    rtl = [point for point in points if re.fullmatch(r"rtl/[^/]+\.sv", point["file"])]
    apply_exclusions(rtl, [dict(exclusion, used=0, reached=0) for exclusion in exclusions])
    return [point for point in rtl if not point.get("excluded")]


def check_first_phase(cov, exclusions):
    # A point counted only before the first cycle reads 0 after the reset
    # clear whether or not its code runs later, so the figures cannot judge
    # it. We read the C++ of every bench of the run, and such a point of the
    # RTL that no exclusion takes fails the run, as does an increment that
    # cannot be placed or a counter line that cannot be read.
    runs = cov / "coverage.list"
    if not runs.exists():
        return [f"{runs} is missing, so the generated code cannot be checked"]
    failed = []
    benches = sorted({text.split()[0] for text in runs.read_text().splitlines() if text.strip()})
    total = 0
    for bench in benches:
        folder = cov / "tests" / bench.rsplit("/", 1)[-1]
        if not list(folder.glob("*.cpp")):
            failed.append(f"{bench}: no generated C++ to check in {folder}")
            continue
        first_only, unplaced, unparsed = first_phase_points(folder)
        first_only, unplaced = counted(first_only, exclusions), counted(unplaced, exclusions)
        total += len(first_only)
        for point in sorted(first_only, key=lambda point: (point["file"], point["line"], point["column"])):
            print(f"  counted only at time 0 in {bench}: {point['file']}:{point['line']} "
                  f"{point['type']} {point['kind']}")
        if first_only:
            failed.append(f"{bench}: {len(first_only)} points counted only at time 0")
        if unplaced:
            failed.append(f"{bench}: {len(unplaced)} points incremented in code that no phase calls")
        if unparsed:
            failed.append(f"{bench}: {unparsed} lines of coverage counters in its C++ not understood")
    print(f"points counted only at time 0: {total}, over the C++ of {len(benches)} benches")
    return failed


def run_tests(test_list, build, cov):
    # The runner takes no extra Verilator options, so a wrapper placed first
    # on its PATH adds the coverage options to every bench it builds. The
    # testbench code is left uninstrumented, which keeps its build and run
    # time down, but its cover properties still count.
    real = shutil.which("verilator")
    if not real:
        sys.exit("coverage: verilator not found")
    (cov / "bin").mkdir(parents=True, exist_ok=True)
    config = cov / "coverage_off.vlt"
    config.write_text("\n".join(['`verilator_config', 'coverage_off -file "dv/*"',
                                 'coverage_off -file "syn/*"'] + build_exclusions()) + "\n")
    wrapper = cov / "bin" / "verilator"
    wrapper.write_text(f'#!/bin/sh\nexec {real} {BUILD_OPTIONS} {config} "$@"\n')
    wrapper.chmod(0o755)

    # Each run writes its own data file
    data = cov / "data"
    shutil.rmtree(data, ignore_errors=True)
    data.mkdir()
    lines = []
    for text in Path(test_list).read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        name = "_".join(fields[:3]).replace("/", "_")
        lines.append(text.replace("@BUILD@", str(build)) +
                     f" +verilator+coverage+file+{data / name}.dat")
    runs = cov / "coverage.list"
    runs.write_text("\n".join(lines) + "\n")

    env = dict(os.environ, BUILD=str(cov), PATH=f"{cov / 'bin'}:{os.environ['PATH']}")
    start = time.monotonic()
    output = []
    with subprocess.Popen(["bash", "dv/run_tests.sh", str(runs)], env=env,
                          stdout=subprocess.PIPE, text=True) as runner:
        for text in runner.stdout:
            print(text, end="", flush=True)
            output.append(text)
    print(f"build and run: {time.monotonic() - start:.0f} s")

    failed = [] if runner.returncode == 0 else ["test run failed"]
    for text in output:
        fields = text.split()
        if fields[:1] == ["PASS"] and not (data / ("_".join(fields[1:4]).replace("/", "_") + ".dat")).exists():
            failed.append(f"{' '.join(fields[1:4])} passed without writing coverage data")
    return failed


def read_known():
    path = Path(os.environ.get("KNOWN", "dv/known_failures.txt"))
    if not path.exists():
        return set()
    known = set()
    for text in path.read_text().splitlines():
        fields = text.split("#")[0].split()
        if fields[:1] == ["coverage"]:
            if len(fields) != 2:
                sys.exit(f"coverage: unparsed line in {path}: {text}")
            known.add(fields[1])
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_list", nargs="?")
    parser.add_argument("--report-only", action="store_true",
                        help="read the data of the last run without building or running")
    args = parser.parse_args()
    if not args.test_list and not args.report_only:
        parser.error("a test list is needed unless --report-only is given")

    build = Path(os.environ.get("BUILD", "build")).resolve()
    cov = build / "coverage"
    cov.mkdir(parents=True, exist_ok=True)
    failed = [] if args.report_only else run_tests(args.test_list, build, cov)

    data = sorted((cov / "data").glob("*.dat"))
    if not data:
        sys.exit("coverage: no coverage data")
    merged = cov / "merged.dat"
    shutil.rmtree(cov / "annotated", ignore_errors=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(dat) for dat in data],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(cov / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    print(f"{len(data)} data files, annotated sources in {cov / 'annotated'}")

    failed += check_reset_start(data)
    exclusions = read_exclusions()
    failed += check_first_phase(cov, exclusions)
    found, present = report(read_points(merged), exclusions)
    failed += found

    # A miss listed in the known failures as "coverage <point>" (or
    # "coverage <unit>" for a unit's figures) is reported and does not fail.
    # A listed point or unit that is absent from the data fails, because a
    # run that never built it cannot show that it is still missed.
    known = read_known()
    listed = []
    for reason in failed:
        subject = reason.split(":")[0] if ":" in reason else reason.removesuffix(" not reached")
        if subject in known and subject in present:
            listed.append(subject)
            print(f"KNOWN ISSUE: {reason}")
        else:
            print(f"COVERAGE FAILED: {reason}")
    for subject in sorted(known - set(listed)):
        if subject in present:
            print(f"NOTE: known coverage miss now met: {subject}")
        else:
            print(f"COVERAGE FAILED: listed miss {subject} is not in the data of this run")
            failed.append(f"listed miss {subject} absent")
    if len(listed) == len(failed):
        print(f"COVERAGE PASSED ({len(listed)} known misses)" if listed else "COVERAGE PASSED")
    sys.exit(0 if len(listed) == len(failed) else 1)


if __name__ == "__main__":
    main()
