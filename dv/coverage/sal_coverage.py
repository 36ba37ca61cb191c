#!/usr/bin/env python3
# ============================================================================
# sal_coverage.py: merges coverage data and checks the goals
# ============================================================================
"""Merges the coverage data of the tests and checks it.

Line points are the statement blocks of Verilator's line coverage and branch
points its if, else, case and ?: arms. A point is counted once per source
position whatever the number of instances and builds that hold it, and it is
hit when any of them hit it. Cover points are the labelled cover properties.
"""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

GOAL_PERCENT = 90.0
CODE_TYPES = ("line", "branch")
HEADER = "# SystemC::Coverage-3"


class CoverageError(Exception):
    pass


# ============================================================================
# Inputs
# ============================================================================
def read_file_list(path, seen=None):
    """Source files of a .f list, nested lists included, in order."""
    seen = seen if seen is not None else []
    if not os.path.isfile(path):
        raise CoverageError(f"source list {path} not found")
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                read_file_list(line[3:].strip(), seen)
            elif line.endswith((".sv", ".v")) and line not in seen:
                seen.append(line)
    return seen


def parse_points(path):
    """Points of a Verilator coverage data file as (fields, count)."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    points = []
    with open(path, encoding="latin-1") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}: no coverage header")
    for number, line in enumerate(lines[1:], start=2):
        match = pattern.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line: {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                raise CoverageError(f"{path}:{number}: unparsed field {item!r}")
            fields[key] = value
        for key in ("f", "l", "t", "o", "h"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: no '{key}' field")
        points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


class Exclusion:
    def __init__(self, text, origin):
        self.origin = origin
        self.used = 0
        match = re.match(r"^(\S+?):(\*|\d+(?:-\d+)?|/.*?/)\s+(\S.*)$", text)
        if not match:
            raise CoverageError(f"{origin}: expected 'file:line reason', "
                                f"'file:first-last reason', 'file:/regex/ reason' "
                                f"or 'file:* reason'")
        self.file, where, self.reason = match.groups()
        self.first = self.last = None
        self.regex = None
        if where == "*":
            self.first, self.last = 0, sys.maxsize
        elif where.startswith("/"):
            self.regex = re.compile(where[1:-1])
        else:
            bounds = [int(value) for value in where.split("-")]
            self.first, self.last = bounds[0], bounds[-1]

    def whole(self):
        return self.first == 0 and self.last == sys.maxsize

    def matches(self, file, line, text):
        if file != self.file or self.whole():
            return False
        if self.regex is not None:
            return bool(self.regex.search(text))
        return self.first <= line <= self.last


def read_exclusions(path):
    if not os.path.isfile(path):
        raise CoverageError(f"exclusion file {path} not found")
    exclusions = []
    with open(path) as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if line and not line.startswith("#"):
                exclusions.append(Exclusion(line, f"{path}:{number}"))
    return exclusions


# ============================================================================
# Merge and annotate
# ============================================================================
def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"{' '.join(command)} failed:\n{result.stdout}{result.stderr}")


def merge(build, tests, errors):
    files = []
    for test in tests:
        path = os.path.join(build, test, "coverage.dat")
        if os.path.isfile(path):
            parse_points(path)
            files.append(path)
        else:
            errors.append(f"test {test}: no coverage data {path}")
    if not files:
        raise CoverageError("no coverage data at all")
    merged = os.path.join(build, "merged.dat")
    run(["verilator_coverage", "--write", merged] + files)
    run(["verilator_coverage", "--annotate", os.path.join(build, "annotated"),
         "--annotate-min", "1", merged])
    return merged


# ============================================================================
# Counting
# ============================================================================
def source_lines(path, cache={}):
    if path not in cache:
        with open(path, encoding="utf-8", errors="replace") as handle:
            cache[path] = handle.read().splitlines()
    return cache[path]


def fold(points):
    """Folds instances into source positions: {(file, type): {key: count}}.

    Points of one instance that share file, line, type, arm and span are told
    apart by their order in that instance.
    """
    folded = defaultdict(dict)
    order = defaultdict(list)
    for fields, count in points:
        if fields["t"] not in CODE_TYPES:
            continue
        position = (fields["f"], int(fields["l"]), fields["t"], fields["o"], fields.get("S", ""))
        order[(fields.get("page", ""), fields["h"], position)].append((int(fields.get("n", 0)), count))
    for (_, _, position), entries in order.items():
        for rank, (_, count) in enumerate(sorted(entries)):
            key = position + (rank,)
            table = folded[(position[0], position[2])]
            table[key] = table.get(key, 0) + count
    return folded


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--sources", nargs="+", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", default="dv/coverage/sal_cover.svh")
    parser.add_argument("--unmet", default="dv/coverage/unmet.txt")
    args = parser.parse_args()

    tests = args.tests.split()
    sources = []
    for path in args.sources:
        for file in read_file_list(path):
            if file.startswith("rtl/") and file not in sources:
                sources.append(file)
    exclusions = read_exclusions(args.exclusions)
    errors = []
    points = parse_points(merge(args.build, tests, errors))
    for fields, _ in points:
        if fields["t"] not in CODE_TYPES + ("user",):
            raise CoverageError(f"unknown point type {fields['t']!r} in {fields['f']}")
    folded = fold(points)

    # Per-file counts
    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    excluded_total = 0
    missed = defaultdict(list)
    for file in sources:
        whole = [item for item in exclusions if item.file == file and item.whole()]
        present = any((file, kind) in folded for kind in CODE_TYPES)
        if present and whole:
            errors.append(f"{whole[0].origin}: {file} has coverage points")
        if not present:
            if whole:
                whole[0].used += 1
                rows.append((file, None, None, 0, whole[0].reason))
            else:
                errors.append(f"{file}: no coverage points in the data")
            continue
        counts = {}
        excluded = 0
        text = source_lines(file)
        for kind in CODE_TYPES:
            hit = total = 0
            for key, count in sorted(folded.get((file, kind), {}).items()):
                line = key[1]
                line_text = text[line - 1] if 0 < line <= len(text) else ""
                rule = next((item for item in exclusions if item.matches(file, line, line_text)),
                            None)
                if rule is not None:
                    rule.used += 1
                    excluded += 1
                    continue
                total += 1
                if count > 0:
                    hit += 1
                else:
                    missed[file].append((line, kind, key[3]))
            counts[kind] = (hit, total)
            totals[kind][0] += hit
            totals[kind][1] += total
        excluded_total += excluded
        rows.append((file, counts["line"], counts["branch"], excluded, ""))

    for item in exclusions:
        if item.used == 0 and not item.whole():
            errors.append(f"{item.origin}: exclusion matches no point")
        if item.file not in sources:
            errors.append(f"{item.origin}: {item.file} is not an RTL source")

    # Table
    def cell(pair):
        if pair is None:
            return f"{'-':>18}"
        hit, total = pair
        percent = 100.0 * hit / total if total else 100.0
        return f"{hit:>5}/{total:<5} {percent:5.1f}%"

    width = max(len(row[0]) for row in rows) if rows else 10
    print(f"{'source':<{width}}  {'lines':>18}  {'branches':>18}  excluded")
    for file, lines, branches, excluded, note in rows:
        suffix = f"  ({note})" if note else ""
        print(f"{file:<{width}}  {cell(lines)}  {cell(branches)}  {excluded:>8}{suffix}")
    print(f"{'total':<{width}}  {cell(tuple(totals['line']))}  "
          f"{cell(tuple(totals['branch']))}  {excluded_total:>8}")

    for kind in CODE_TYPES:
        hit, total = totals[kind]
        if total == 0 or 100.0 * hit / total < GOAL_PERCENT:
            errors.append(f"{kind} coverage {hit}/{total} below {GOAL_PERCENT:.0f}%")

    print("exclusions:")
    for item in exclusions:
        matched = "whole file" if item.whole() else f"{item.used} points"
        print(f"  {item.origin}: {matched}: {item.reason}")

    # Uncovered points
    listing = os.path.join(args.build, "uncovered.txt")
    with open(listing, "w") as handle:
        for file in sources:
            for line, kind, arm in sorted(set(missed[file])):
                text = source_lines(file)[line - 1].strip() if line > 0 else ""
                handle.write(f"{file}:{line}: {kind} {arm}: {text}\n")
    print(f"uncovered points: {listing}, annotated sources: {args.build}/annotated")

    # Cover points
    expected = []
    if not os.path.isfile(args.cover):
        errors.append(f"cover point file {args.cover} not found")
    else:
        with open(args.cover) as handle:
            expected = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)
        if not expected:
            errors.append(f"{args.cover}: no labelled cover property")
    hits = defaultdict(int)
    seen = set()
    for fields, count in points:
        if fields["t"] == "user":
            seen.add(fields["o"])
            hits[fields["o"]] += count
    # Cover points that no written test can reach yet, each with its reason
    unmet = {}
    with open(args.unmet) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    raise CoverageError(f"{args.unmet}: {name} has no reason")
                unmet[name] = reason.strip()

    print("cover points:")
    for name in expected + sorted(set(hits) - set(expected)):
        if name not in seen:
            state = "not in the data"
        else:
            state = "hit" if hits[name] > 0 else "MISSED"
        print(f"  {name:<32} {hits.get(name, 0):>10}  {state}")
        if name not in seen:
            errors.append(f"cover point {name} is not in the data")
        elif hits[name] == 0 and name in unmet:
            print(f"  {'':<32} {'':>10}  known unmet: {unmet[name]}")
        elif hits[name] == 0:
            errors.append(f"cover point {name} was never hit")
        elif name in unmet:
            errors.append(f"cover point {name} is hit but listed in {args.unmet}")
    for name in unmet:
        if name not in expected:
            errors.append(f"{args.unmet}: {name} is not a cover point")

    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: {error}")
        print("coverage: FAIL")
        sys.exit(1)
