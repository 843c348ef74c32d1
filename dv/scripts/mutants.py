#!/usr/bin/env python3
# ============================================================================
# mutants.py
# Draw one-line RTL faults, run each against its test
# ============================================================================
# These are deliberate test bugs. Each is applied to a copy of the tree in
# the build folder, never to the product.

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
TESTS = "dv/mutants/tests.txt"
BUILD_TIMEOUT = 3600
SIM_TIMEOUT = 900
PROOF_TIMEOUT = 1800
FULL_SIZE = {"top", "upd"}
HEADER = "id\tfile\tline\told\tnew\ttest\n"
CONTROL_UNITS = {"frontend", "update", "csr", "common"}
SKIP_UNITS = {"pkg", "top", "include", "models", "lint"}
SEED = "20261220"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + 1", " + 2"), (" - 1", " + 1"),
    (" < ", " <= "), (" > ", " >= "), ("~", ""), ("!", ""),
]


def mutate(text):
    for old, new in OPERATORS:
        if old == "!" and ("!=" in text or "!rst" in text):
            continue
        if old in text:
            return text.replace(old, new, 1)
    return None


def file_candidates(path, first=1, last=None):
    """Logic lines of one file, outside assertions and declarations."""
    lines = []
    depth = 0
    for number, text in enumerate(open(path).read().split("\n"), 1):
        stripped = text.strip()
        if stripped == "// Assertions":
            break
        in_macro = depth > 0 or stripped.startswith("`")
        depth = max(0, depth + text.count("(") - text.count(")")) if in_macro else 0
        if in_macro or stripped.startswith("//") or "rst_ni" in text:
            continue
        if re.match(r"(logic|input|output|parameter|localparam|typedef|import)\b", stripped):
            continue
        if number < first or (last is not None and number > last):
            continue
        if mutate(text) is not None:
            lines.append((path, number, text))
    return lines


def candidates(unit_class):
    """Logic lines of the units of one class."""
    lines = []
    for unit in sorted(os.listdir("rtl")):
        if unit in SKIP_UNITS or not os.path.isdir(os.path.join("rtl", unit)):
            continue
        if ("control" if unit in CONTROL_UNITS else "data") != unit_class:
            continue
        for name in sorted(os.listdir(os.path.join("rtl", unit))):
            if name.endswith(".sv"):
                lines += file_candidates(os.path.join("rtl", unit, name))
    return lines


def pick(pool, count, seed):
    listing = "\n".join(f"{p}\t{n}" for p, n, _ in pool) + "\n"
    picked = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True).stdout.split("\n")
    index = {(p, str(n)): t for p, n, t in pool}
    return [(p, n, index[(p, n)]) for p, n in (e.split("\t") for e in picked if e)]


def draw(pools, count, seed):
    """Append count rows from each pool, skipping lines already in the table."""
    tests = dict(line.split()[:2] for line in open(TESTS) if line.strip() and not line.startswith("#"))
    rows = open(TABLE).read().splitlines()[1:] if os.path.exists(TABLE) else []
    drawn = {(row.split("\t")[1], row.split("\t")[2]) for row in rows}
    next_id = max([int(row.split("\t")[0][1:]) for row in rows], default=0) + 1
    out = []
    for pool in pools:
        pool = [c for c in pool if (c[0], str(c[1])) not in drawn]
        for path, number, text in pick(pool, count, seed):
            unit = path.split("/")[1]
            out.append(f"m{next_id}\t{path}\t{number}\t{text}\t{mutate(text)}\t{tests[unit]}\n")
            next_id += 1
    with open(TABLE, "a") as table:
        if not rows:
            table.write(HEADER)
        table.writelines(out)


def file_pool(spec):
    """path or path:first-last"""
    path, _, span = spec.partition(":")
    first, _, last = span.partition("-")
    return file_candidates(path, int(first or 1), int(last) if last else None)


def file_list(base, listing):
    """Expand a nested file list into absolute paths below base."""
    files = []
    for entry in open(os.path.join(base, listing)).read().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            files += file_list(base, entry)
        elif entry.startswith("+incdir+"):
            files.append("+incdir+" + os.path.join(base, entry[len("+incdir+"):]))
        else:
            files.append(os.path.join(base, entry))
    return files


def make(tree, build, *args, timeout=None):
    command = ["make", "-C", tree, "--no-print-directory", f"BUILD={build}", *args]
    return subprocess.run(command, capture_output=True, text=True, timeout=timeout)


def simulate(tree, build, test, log):
    """Run bench:test:seed in tree; return PASS, FAIL, TIMEOUT or NOBINARY."""
    bench, name, seed = test.split(":")
    top = make(tree, build, "-s", f"print-top-{bench}").stdout.strip()
    binary = os.path.join(tree, build, "sim", bench, "V" + top)
    if not os.access(binary, os.X_OK):
        return "NOBINARY"
    try:
        result = subprocess.run(
            [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+TEST={name}", f"+SEED={seed}"],
            cwd=tree, capture_output=True, text=True, timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    open(log, "w").write(result.stdout + result.stderr)
    output = result.stdout + result.stderr
    clean = not re.search(r"^TEST FAILED|%Error|Assertion failed", output, re.M)
    passed = result.returncode == 0 and re.search(r"^TEST PASSED", output, re.M) and clean
    return "PASS" if passed else "FAIL"


def copy_tree(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "sw", "Makefile"):
        (shutil.copytree if os.path.isdir(item) else shutil.copy)(item, os.path.join(copy, item))


def prove(row, copy):
    """Run the row's eqy script on gold and the mutated copy."""
    ident, path = row[0], row[1]
    proof = row[5].split(":", 1)[1].strip()
    config = open(proof).read().replace("@ROOT@", os.getcwd())
    config = config.replace("@GOLD@", os.path.abspath(path))
    config = config.replace("@GATE@", os.path.abspath(os.path.join(copy, path)))
    for tag, base in (("@GOLD_F@", os.getcwd()), ("@GATE_F@", os.path.abspath(copy))):
        listing = os.path.join(copy, tag.strip("@").lower() + ".f")
        open(listing, "w").write("\n".join(file_list(base, "rtl/macl.f")) + "\n")
        config = config.replace(tag, os.path.abspath(listing))
    open(os.path.join(copy, "proof.eqy"), "w").write(config)
    try:
        proved = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=copy, capture_output=True,
                                timeout=PROOF_TIMEOUT).returncode == 0
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "eqy"
    return ("EQUIVALENT" if proved else "SURVIVED"), "eqy"


def run_row(row, build, jobs):
    """Apply one row to its own copy, build its bench and run its test."""
    ident, path, number, old, new, test = row
    if test.startswith("waived"):
        return "WAIVED", test
    lines = open(path).read().split("\n")
    if len(lines) < int(number) or lines[int(number) - 1] != old:
        return "GONE", "old text not at its line"
    copy = os.path.join(build, ident)
    copy_tree(copy)
    lines[int(number) - 1] = new
    open(os.path.join(copy, path), "w").write("\n".join(lines))

    # The copy must also pass the front end of lint and synthesis
    slang = subprocess.run(["slang", "-q", "--top", "macl_top", "-f", "rtl/macl.f"], cwd=copy,
                           capture_output=True, text=True)
    if slang.returncode != 0:
        outcome = "BROKEN", "slang rejects it"
    elif test.startswith("eqy:"):
        outcome = prove(row, copy)
    else:
        bench = test.split(":")[0]
        try:
            built = make(copy, "build", f"JOBS={jobs}", f"bench-{bench}", timeout=BUILD_TIMEOUT).returncode == 0
        except subprocess.TimeoutExpired:
            built = None
        if built is None:
            outcome = "TIMEOUT", "build"
        elif not built:
            outcome = "BROKEN", "does not build"
        else:
            result = simulate(copy, "build", test, os.path.join(build, ident + ".log"))
            outcome = {"FAIL": "KILLED", "PASS": "SURVIVED"}.get(result, result), test
    shutil.rmtree(copy, ignore_errors=True)
    return outcome


def check_bench(bench, tests, tree_build, build, jobs):
    """Build one bench in the tree's own build folder and run its tests there."""
    make(".", tree_build, f"JOBS={jobs}", f"bench-{bench}")
    return {test: simulate(".", tree_build, test, os.path.join(build, "base_" + test.replace(":", "_") + ".log"))
            for test in tests}


def run(tree_build, only, parallel, jobs):
    build = os.path.abspath(os.path.join(tree_build, "mutants"))
    rows = [row.split("\t") for row in open(TABLE).read().splitlines()[1:]]
    rows = [row for row in rows if not only or re.search(only, row[0] + " " + row[1])]
    os.makedirs(build, exist_ok=True)

    # Every test must pass on the unmutated tree for a kill to count. Its
    # bench is built in the tree's own build folder, where make test may
    # have built it already, alongside the first rows.
    tests = sorted({row[5] for row in rows if re.match(r"\w+:\w+:\d+$", row[5])})
    benches = sorted({test.split(":")[0] for test in tests})
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(parallel) as pool:
        checks = {bench: pool.submit(check_bench, bench, [t for t in tests if t.startswith(bench + ":")],
                                     tree_build, build, jobs)
                  for bench in benches}
        # rows on full-size benches take longest and start first
        ordered = sorted(rows, key=lambda row: row[5].split(":")[0] not in FULL_SIZE)
        futures = {pool.submit(run_row, row, build, jobs): row for row in ordered}
        baseline = {}
        for bench in benches:
            baseline.update(checks[bench].result())
        for test in tests:
            print(f"BASELINE   {baseline[test]} {test}", flush=True)
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, detail = future.result()
            if outcome in ("KILLED", "SURVIVED") and baseline.get(row[5]) != "PASS":
                outcome, detail = "NOBASE", f"{row[5]} fails on the unmutated tree"
            counts[outcome] = counts.get(outcome, 0) + 1
            print(f"{outcome:<10} {row[0]:<4} {row[1]}:{row[2]} {detail}", flush=True)

    passed = counts.get("KILLED", 0) + counts.get("EQUIVALENT", 0)
    failed = len(rows) - passed - counts.get("WAIVED", 0)
    print(" ".join(f"{counts[k]} {k.lower()}" for k in sorted(counts)))
    print(f"{passed} passed, {failed} failed")
    return failed == 0


if __name__ == "__main__":
    command = sys.argv[1] if len(sys.argv) > 1 else "run"
    if command == "draw":
        count = int(sys.argv[2]) if len(sys.argv) > 2 else 30
        seed = sys.argv[3] if len(sys.argv) > 3 else SEED
        draw([candidates("control"), candidates("data")], count // 2, seed)
    elif command == "draw-files":
        count, seed = int(sys.argv[2]), sys.argv[3]
        draw([file_pool(spec) for spec in sys.argv[4:]], count, seed)
    elif command == "run":
        parallel = int(os.environ.get("PARALLEL", "4"))
        jobs = max(1, int(os.environ.get("JOBS", os.cpu_count())) // parallel)
        sys.exit(0 if run(os.environ.get("BUILD", "build"), os.environ.get("ONLY", ""), parallel, jobs) else 1)
    else:
        sys.exit("usage: mutants.py draw [count] [seed] | draw-files count seed path[:first-last]... | run")
