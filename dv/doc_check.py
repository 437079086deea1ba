#!/usr/bin/env python3
"""Check the tests named in the design review and the verification plan against dv/tests.list."""
import re
import sys

LIST = "dv/tests.list"
MUTANTS = "dv/mutants/mutants.tsv"
REVIEW = "doc/design_review.rst"
PLAN = "doc/verification.rst"

lines = set()
for text in open(LIST):
    fields = text.split("#")[0].split()
    if fields:
        if len(fields) < 3 or not fields[2].isdigit():
            sys.exit(f"doc_check: cannot parse {LIST} line: {text.strip()}")
        lines.add(tuple(fields[:3]))
tests = {line[:2] for line in lines}
benches = {bench for bench, _ in tests}

# A short name is the bench's folder name, as in issue/r5_vxsat
short = {}
for bench in benches:
    short.setdefault(bench.split("/")[-1], []).append(bench)

full_form = re.compile(r"((?:unit|top)/[\w/]+) (\w+)(?: (\d+))?(?: \+\S+)*")
short_form = re.compile(r"(\w+)/(\w+)")


def named_tests(path):
    errors, named = [], set()
    text = open(path).read()
    for literal in re.findall(r"``(.+?)``", text, re.S):
        literal = " ".join(literal.split())
        match = full_form.fullmatch(literal)
        if match:
            bench, test, seed = match.groups()
        else:
            match = short_form.fullmatch(literal)
            if not match or match[1] not in short or literal in benches:
                continue
            if len(short[match[1]]) > 1:
                errors.append(f"{path}: {literal} names more than one bench")
                continue
            bench, test, seed = short[match[1]][0], match[2], None
        if (bench, test) not in tests:
            errors.append(f"{path}: {literal} is not a test of {LIST}")
        elif seed and (bench, test, seed) not in lines:
            errors.append(f"{path}: {literal} is not a line of {LIST}")
        named.add((bench, test))
    return errors, named, text


errors, _, _ = named_tests(REVIEW)
plan_errors, planned, plan_text = named_tests(PLAN)
errors += plan_errors
for bench, test in sorted(tests - planned):
    errors.append(f"{PLAN}: no mention of {bench} {test}")

# Every mutant is in the plan, and its test is a line of the list
for row in open(MUTANTS):
    if row.startswith("M"):
        fields = row.rstrip("\n").split("\t")
        if tuple(fields[6].split()[:3]) not in lines:
            errors.append(f"{MUTANTS}: the test of {fields[0]} is not a line of {LIST}")
        if not re.search(rf"\b{fields[0]}\b", plan_text):
            errors.append(f"{PLAN}: no mention of mutant {fields[0]}")

for error in errors:
    print(error)
print(f"doc_check: {len(tests)} tests, {len(errors)} errors")
sys.exit(1 if errors else 0)
