#!/usr/bin/env python3
# ============================================================================
# check_pnr.py
# Pass or fail of the routed layout from flow reports
# ============================================================================

import json
import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9.]+|(?i:nan|-?inf))"

# The timer reports a slack near 1e30 where no path is timed
NO_PATH_SLACK = 1e20

SIGNOFF_LINES = {
    "timing": re.compile(
        rf"(setup|hold) +(WC|BC) worst {NUMBER} tns {NUMBER} violators (\d+)"),
    "routing": re.compile(r"nets (\d+) unrouted (\d+)"),
    "ports": re.compile(
        rf"(input|output) bits (\d+) missing (\d+) unreferenced (\d+) "
        rf"min {NUMBER} {NUMBER} max {NUMBER} {NUMBER}"),
}
EXPECTED = {
    "timing": {(c, k) for c in ("setup", "hold") for k in ("WC", "BC")},
    "routing": {("routing",)},
    "ports": {("input",), ("output",)},
}
DRC_LINE = re.compile(r"violation type: |\s+(srcs|bbox|congestion information|comment)\b")

errors = []


def fail(message):
    errors.append(message)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return None
    return path.read_text()


# ----------------------------------------------------------------------------
# Sign-off report
# ----------------------------------------------------------------------------
def check_signoff(text):
    seen = {name: set() for name in SIGNOFF_LINES}
    section = None
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("== "):
            section = line[3:].strip()
            if section not in SIGNOFF_LINES:
                fail(f"6_signoff.rpt:{number}: unknown section '{section}'")
                section = None
            continue
        match = SIGNOFF_LINES[section].fullmatch(line.strip()) if section else None
        if not match:
            fail(f"6_signoff.rpt:{number}: unparsed line '{line}'")
            continue
        fields = match.groups()

        if section == "timing":
            check, corner, worst, tns, violators = fields
            seen[section].add((check, corner))
            if not 0 <= float(worst) < NO_PATH_SLACK or float(tns) < 0 or int(violators):
                fail(f"{check} at {corner}: worst slack {worst}, tns {tns}, "
                     f"{violators} violating endpoints")
        elif section == "routing":
            seen[section].add(("routing",))
            if int(fields[0]) == 0 or int(fields[1]):
                fail(f"{fields[1]} of {fields[0]} nets unrouted")
        else:
            direction, bits, missing, unreferenced = fields[:4]
            low_min, high_min, low_max, high_max = map(float, fields[4:])
            seen[section].add((direction,))
            if int(bits) == 0 or int(missing):
                fail(f"{missing} minimum or maximum delays missing on {bits} {direction} bits")
            if int(unreferenced):
                fail(f"{unreferenced} {direction} bits with delays not moved onto the clock tree")
            if not high_min < low_max:
                fail(f"{direction} minimum delays ({low_min} to {high_min}) "
                     f"not below maximum delays ({low_max} to {high_max})")

    for name, keys in EXPECTED.items():
        for key in sorted(keys - seen[name]):
            fail(f"6_signoff.rpt: section '{name}' lacks {' '.join(key)}")


# ----------------------------------------------------------------------------
# Router DRC
# ----------------------------------------------------------------------------
def check_drc(text, metrics_text):
    violations = 0
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            fail(f"5_route_drc.rpt:{number}: unparsed line '{line}'")
        violations += line.startswith("violation type: ")
    if violations:
        fail(f"{violations} router DRC violations")

    try:
        drc_errors = json.loads(metrics_text)["detailedroute__route__drc_errors"]
    except (ValueError, KeyError, TypeError):
        fail("5_2_route.json: no detailedroute__route__drc_errors metric")
        return
    if drc_errors != 0:
        fail(f"router reports {drc_errors} DRC errors")


def check_unit(work, unit):
    reports = work / unit / "reports" / "asap7" / unit / "base"
    logs = work / unit / "logs" / "asap7" / unit / "base"
    before = len(errors)

    signoff = read(reports / "6_signoff.rpt")
    if signoff is not None:
        check_signoff(signoff)

    drc = read(reports / "5_route_drc.rpt")
    metrics = read(logs / "5_2_route.json")
    if drc is not None and metrics is not None:
        check_drc(drc, metrics)

    errors[before:] = [f"{unit}: {message}" for message in errors[before:]]
    print(f"{unit}: " + ("failed" if len(errors) > before else "passed"))


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_pnr.py WORK_DIR UNIT...")
    work = Path(sys.argv[1])
    for unit in sys.argv[2:]:
        check_unit(work, unit)

    for message in errors:
        print(f"FAIL {message}")
    print("pnr check " + ("failed" if errors else "passed"))
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
