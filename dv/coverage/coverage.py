#!/usr/bin/env python3
# ============================================================================
# coverage.py
# Merge test coverage, check line, branch and bin targets
# ============================================================================

import argparse
import collections
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
# Folder of the signature matcher under rtl/ and dv/
SIG_FOLDER = "sig"


def fail(errors, message):
    errors.append(message)
    print("ERROR: " + message)


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            return None
        fields[name] = value
    if "t" not in fields or "f" not in fields:
        return None
    return fields


def span_lines(fields):
    spec = fields.get("S")
    if not spec:
        return [int(fields["l"])]
    lines = []
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def is_sig_path(path):
    return path.split("/")[1:2] == [SIG_FOLDER]


def source_path(path, root):
    return os.path.relpath(os.path.realpath(os.path.join(root, path)), root)


def read_exclusions(path, root, errors):
    exclusions = {}
    if not os.path.isfile(path):
        fail(errors, f"no exclusion file {path}")
        return exclusions
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|", 2)]
            where = f"{path}:{number}"
            if len(fields) != 3 or not all(fields) or ":" not in fields[0]:
                fail(errors, f"{where}: expected 'file:line | source text | reason'")
                continue
            file_name, _, line = fields[0].rpartition(":")
            try:
                with open(os.path.join(root, file_name)) as source:
                    source_lines = source.read().splitlines()
                line = int(line)
            except (OSError, ValueError):
                fail(errors, f"{where}: cannot read {fields[0]}")
                continue
            if not 0 < line <= len(source_lines) or fields[1] not in source_lines[line - 1]:
                fail(errors, f"{where}: '{fields[1]}' is not on {fields[0]}")
                continue
            exclusions[(file_name, line)] = fields[2]
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--no-data", default="", metavar="TESTS",
                        help="tests of the list that write no coverage data by design")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    root = os.getcwd()
    errors = []
    out = os.path.join(args.build, "coverage")

    # Data files, one per test. A test that writes no data must be named,
    # and a named test that leaves a data file is an error as well.
    no_data = set(args.no_data.split())
    for test in sorted(no_data - set(args.tests)):
        fail(errors, f"{test} is listed as writing no coverage data but is not a test")
    data = []
    for test in args.tests:
        name = os.path.join(out, test.replace(":", "_") + ".dat")
        if test in no_data:
            if os.path.exists(name):
                fail(errors, f"{test} is listed as writing no coverage data but wrote {name}")
            continue
        if os.path.isfile(name):
            data.append(name)
        else:
            fail(errors, f"no coverage data for {test} ({name})")
    if no_data:
        print(f"no coverage data by design: {' '.join(sorted(no_data))}")
    if not data:
        fail(errors, "no coverage data at all")
        return 1

    # Every line of every data file must parse, because the merge drops
    # lines it cannot read without an error.
    for name in data:
        with open(name) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if text.startswith("# SystemC::Coverage"):
                    continue
                match = POINT.match(text)
                if not match or parse_key(match.group(1)) is None:
                    fail(errors, f"{name}:{number}: cannot parse '{text[:80]}'")

    # Merge
    merged = os.path.join(out, "merged.dat")
    for option in ("--write", "--write-info"):
        target = merged if option == "--write" else os.path.join(out, "merged.info")
        result = subprocess.run(["verilator_coverage", option, target] + data)
        if result.returncode != 0:
            fail(errors, f"verilator_coverage {option} failed")
            return 1

    exclusions = read_exclusions(args.exclusions, root, errors)
    used = set()

    # Points of the shipped RTL and every bin
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    with open(merged) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            fields = parse_key(match.group(1)) if match else None
            if fields is None:
                fail(errors, f"{merged}:{number}: cannot parse '{text[:80]}'")
                continue
            count = int(match.group(2))
            path = source_path(fields["f"], root)
            kind = fields["t"]
            if kind in ("user", "covergroup"):
                if (path, int(fields["l"])) in exclusions:
                    used.add((path, int(fields["l"])))
                    continue
                label = fields["h"] if kind == "covergroup" else fields.get("o", "cover")
                bins[(path, int(fields["l"]), label)] += count
                continue
            if not path.startswith("rtl/") or path.startswith("rtl/models/"):
                continue
            if kind == "branch":
                line = int(fields["l"])
                if (path, line) in exclusions:
                    used.add((path, line))
                else:
                    branches[(path, line, fields.get("n"), fields.get("o"))] += count
            if kind == "line" or "S" in fields:
                for line in span_lines(fields):
                    if (path, line) in exclusions:
                        used.add((path, line))
                    else:
                        lines[(path, line)] += count

    for key in sorted(set(exclusions) - used):
        fail(errors, f"exclusion {key[0]}:{key[1]} matches no coverage point")

    # Per unit, a folder under rtl/ for the classifier and the shared
    # wrappers, a folder under rtl/sig/ for the signature matcher
    def unit_of(path):
        parts = path.split("/")
        if parts[1] == SIG_FOLDER and len(parts) > 3:
            return f"{SIG_FOLDER}/{parts[2]}"
        return parts[1]

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        entry = totals[unit_of(path)]
        entry[0] += count > 0
        entry[1] += 1
    for (path, *_), count in branches.items():
        entry = totals[unit_of(path)]
        entry[2] += count > 0
        entry[3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    # Each block has its own units and total
    print(f"{'Unit':<14} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for block, label in ((False, "total"), (True, f"{SIG_FOLDER} total")):
        overall = [0, 0, 0, 0]
        for unit in sorted(u for u in totals if u.startswith(SIG_FOLDER + "/") == block):
            entry = totals[unit]
            overall = [a + b for a, b in zip(overall, entry)]
            line_pct = percent(entry[0], entry[1])
            branch_pct = percent(entry[2], entry[3])
            print(f"{unit:<14} {entry[0]:>6}/{entry[1]:<6} {line_pct:>6.1f} "
                  f"{entry[2]:>6}/{entry[3]:<6} {branch_pct:>6.1f}")
            if line_pct < LINE_TARGET or branch_pct < BRANCH_TARGET:
                fail(errors, f"unit {unit} below {LINE_TARGET:.0f}% lines or "
                     f"{BRANCH_TARGET:.0f}% branches")
        if not overall[1]:
            continue
        line_pct = percent(overall[0], overall[1])
        branch_pct = percent(overall[2], overall[3])
        print(f"{label:<14} {overall[0]:>6}/{overall[1]:<6} {line_pct:>6.1f} "
              f"{overall[2]:>6}/{overall[3]:<6} {branch_pct:>6.1f}")
        if line_pct < LINE_TARGET or branch_pct < BRANCH_TARGET:
            fail(errors, f"{label} below target")

    # Holes
    holes = os.path.join(out, "holes.txt")
    with open(holes, "w") as handle:
        for path, line in sorted(key for key, count in lines.items() if count == 0):
            handle.write(f"line    {path}:{line}\n")
        for path, line, column, arm in sorted(
                (key for key, count in branches.items() if count == 0), key=str):
            handle.write(f"branch  {path}:{line} col {column} {arm}\n")
        for path, line, label in sorted(key for key, count in bins.items() if count == 0):
            handle.write(f"bin     {path}:{line} {label}\n")

    empty = sorted(key for key, count in bins.items() if count == 0)
    for block, label in ((False, ""), (True, f"{SIG_FOLDER}: ")):
        block_bins = [key for key in bins if is_sig_path(key[0]) == block]
        if block_bins:
            block_empty = [key for key in empty if is_sig_path(key[0]) == block]
            print(f"{label}{len(block_bins) - len(block_empty)} of {len(block_bins)} "
                  "cover bins hit")
    for path, line, label in empty:
        fail(errors, f"empty bin {label} ({path}:{line})")
    if not bins:
        fail(errors, "no cover points in the data")

    print(f"holes listed in {holes}")
    print("coverage " + ("FAILED" if errors else "PASSED"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
