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
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

BUILD_TIMEOUT = 3600
SIM_TIMEOUT = 900
PROOF_TIMEOUT = 900
TOP_LEVEL = {"top", "upd", "top_small", "upd_small", "sig", "sig_small"}
TOPS = {}
HEADER = "id\tfile\tline\told\tnew\ttest\n"

# Each block keeps its own table. Units are the folders below its RTL root.
BLOCKS = {
    "acl": {"table": "dv/mutants/mutants.tsv", "tests": "dv/mutants/tests.txt", "root": "rtl",
            "top": "macl_top", "list": "rtl/macl.f", "prefix": "m",
            "control": {"frontend", "update", "csr", "common"},
            "skip": {"pkg", "top", "include", "models", "lint", "sig"}},
    "sig": {"table": "dv/sig/mutants/mutants.tsv", "tests": "dv/sig/mutants/tests.txt",
            "root": "rtl/sig", "top": "macl_sig_top", "list": "rtl/sig/sig.f", "prefix": "s",
            "control": {"frontend", "events", "csr"},
            "skip": {"pkg", "top"}},
}
BLOCK = BLOCKS["acl"]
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
        # A loop bound of a generate block changes the hardware's shape, so
        # its faults do not elaborate
        if re.match(r"for \(genvar\b", stripped):
            continue
        if number < first or (last is not None and number > last):
            continue
        if mutate(text) is not None:
            lines.append((path, number, text))
    return lines


def candidates(unit_class):
    """Logic lines of the units of one class."""
    lines = []
    root = BLOCK["root"]
    for unit in sorted(os.listdir(root)):
        if unit in BLOCK["skip"] or not os.path.isdir(os.path.join(root, unit)):
            continue
        if ("control" if unit in BLOCK["control"] else "data") != unit_class:
            continue
        for name in sorted(os.listdir(os.path.join(root, unit))):
            if name.endswith(".sv"):
                lines += file_candidates(os.path.join(root, unit, name))
    return lines


def block_of(row):
    return next(block for block in BLOCKS.values() if block["prefix"] == row[0][0])


def unit_of(path):
    return os.path.relpath(path, BLOCK["root"]).split("/")[0]


def pick(pool, count, seed):
    listing = "\n".join(f"{p}\t{n}" for p, n, _ in pool) + "\n"
    picked = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True).stdout.split("\n")
    index = {(p, str(n)): t for p, n, t in pool}
    return [(p, n, index[(p, n)]) for p, n in (e.split("\t") for e in picked if e)]


def draw(pools, count, seed):
    """Append count rows from each pool, skipping lines already in the table."""
    tests = dict(line.split()[:2] for line in open(BLOCK["tests"])
                 if line.strip() and not line.startswith("#"))
    rows = open(BLOCK["table"]).read().splitlines()[1:] if os.path.exists(BLOCK["table"]) else []
    drawn = {(row.split("\t")[1], row.split("\t")[2]) for row in rows}
    next_id = max([int(row.split("\t")[0][1:]) for row in rows], default=0) + 1
    out = []
    for pool in pools:
        pool = [c for c in pool if (c[0], str(c[1])) not in drawn]
        for path, number, text in pick(pool, count, seed):
            unit = unit_of(path)
            out.append(f"{BLOCK['prefix']}{next_id}\t{path}\t{number}\t{text}\t{mutate(text)}\t{tests[unit]}\n")
            next_id += 1
    with open(BLOCK["table"], "a") as table:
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
    command = ["make", "-C", tree, "--no-print-directory", f"BUILD={build}", "MUTANT_BUILD=1", *args]
    return subprocess.run(command, capture_output=True, text=True, timeout=timeout)


def first_failure(output):
    for line in output.splitlines():
        assertion = re.search(r"Assertion failed in ([\w.\[\]]+)", line)
        if assertion:
            return assertion.group(1).split(".")[-1]
        if re.search(r"TEST FAILED|%Error", line):
            return re.sub(r"\s+", " ", line.strip())[:100]
    return "no failure line"


def simulate(tree, bench, test, log):
    """Run bench:test:seed in tree; return PASS, FAIL, TIMEOUT or NOBINARY and the first failure."""
    _, name, seed = test.split(":")
    binary = os.path.join(tree, "build", "sim", bench, "V" + TOPS[bench])
    if not os.access(binary, os.X_OK):
        return "NOBINARY", "no binary"
    try:
        result = subprocess.run(
            [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+TEST={name}", f"+SEED={seed}"],
            cwd=tree, capture_output=True, text=True, timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", f"{test} ran past {SIM_TIMEOUT} s"
    output = result.stdout + result.stderr
    open(log, "w").write(output)
    clean = not re.search(r"^TEST FAILED|%Error|Assertion failed", output, re.M)
    if result.returncode == 0 and re.search(r"^TEST PASSED", output, re.M) and clean:
        return "PASS", ""
    return "FAIL", first_failure(output)


def copy_tree(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "sw", "syn", "Makefile"):
        (shutil.copytree if os.path.isdir(item) else shutil.copy)(item, os.path.join(copy, item))


def build_bench(copy, bench, jobs):
    """Build one bench in a copy; return None, or the reason it did not build."""
    try:
        built = make(copy, "build", f"JOBS={jobs}", f"bench-{bench}", timeout=BUILD_TIMEOUT)
    except subprocess.TimeoutExpired:
        return f"build ran past {BUILD_TIMEOUT} s"
    return None if built.returncode == 0 else "does not build"


def run_proof(command, copy, log):
    """Run one proof tool in the copy; return its return code, or None past the limit."""
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=copy, stdout=output, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            return process.wait(timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            # Kill the whole group, because the solvers run as child processes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def prove(row, copy, block, log):
    """Run the row's eqy or sby script on gold and the mutated copy."""
    path = row[1]
    tool, proof = (part.strip() for part in row[5].split(":", 1))
    config = open(proof).read().replace("@ROOT@", os.getcwd())
    config = config.replace("@GOLD@", os.path.abspath(path))
    config = config.replace("@GATE@", os.path.abspath(os.path.join(copy, path)))
    for tag, base in (("@GOLD_F@", os.getcwd()), ("@GATE_F@", os.path.abspath(copy))):
        listing = os.path.join(copy, tag.strip("@").lower() + ".f")
        open(listing, "w").write("\n".join(file_list(base, block["list"])) + "\n")
        config = config.replace(tag, os.path.abspath(listing))
    open(os.path.join(copy, "proof." + tool), "w").write(config)
    if tool == "eqy":
        code = run_proof(["eqy", "-f", "proof.eqy"], copy, log)
        proved = code == 0
    else:
        code = run_proof(["sby", "-f", "--prefix", "proof", "proof.sby"], copy, log)
        # Every task of the script must report PASS. A task folder without a
        # status file means the task never finished.
        section = re.search(r"^\[tasks\]\n(.*?)(?=^\[|\Z)", config, re.M | re.S)
        lines = section.group(1).splitlines() if section else []
        tasks = [task for line in lines for task in line.split("#")[0].split(":")[0].split()]
        folders = ["proof_" + task for task in tasks] or ["proof"]
        status = [os.path.join(copy, folder, "status") for folder in folders]
        proved = code == 0 and all(
            os.path.exists(each) and open(each).read().split()[:1] == ["PASS"] for each in status)
    if code is None:
        return "TIMEOUT", f"{tool} ran past {PROOF_TIMEOUT} s"
    return ("EQUIVALENT", proof) if proved else ("SURVIVED", f"{proof} fails")


def run_base(bench, tests, build, jobs, built, done):
    """Build one bench on an unmutated copy and run the tests that the rows name."""
    start = time.time()
    copy = os.path.join(build, "base")
    times = {}
    results = {}
    # The rows of this bench wait for it, so it reports done even when it
    # raises; the raise then fails the run where its result is read.
    try:
        reason = build_bench(copy, bench, jobs)
        times["build"] = time.time() - start
        for test in tests:
            start = time.time()
            log = os.path.join(build, "base_" + test.replace(":", "_") + ".log")
            results[test] = simulate(copy, bench, test, log)[0] if reason is None else "NOBUILD"
            times[test] = time.time() - start
    finally:
        with built:
            done[bench] = times
            built.notify_all()
    return results, times


def run_row(row, build, jobs, block):
    """Apply one row to its own copy, then prove it or build its bench and run its tests."""
    ident, path, number, old, new, test = row
    times = {"row": time.time()}
    if test.startswith("waived"):
        return ("WAIVED", test), {}
    lines = open(path).read().split("\n")
    if len(lines) < int(number) or lines[int(number) - 1] != old:
        return ("GONE", "old text not at its line"), {}
    copy = os.path.join(build, ident)
    copy_tree(copy)
    lines[int(number) - 1] = new
    open(os.path.join(copy, path), "w").write("\n".join(lines))

    # The copy must also pass the front end of lint and synthesis
    slang = subprocess.run(["slang", "-q", "--top", block["top"], "-f", block["list"]], cwd=copy,
                           capture_output=True, text=True)
    if slang.returncode != 0:
        outcome = "BROKEN", "slang rejects it"
    elif test.startswith(("eqy:", "sby:")):
        start = time.time()
        outcome = prove(row, copy, block, os.path.join(build, f"{ident}_proof.log"))
        times[test[:3]] = time.time() - start
    else:
        bench = test.split()[0].split(":")[0]
        start = time.time()
        reason = build_bench(copy, bench, jobs)
        times["build"] = time.time() - start
        if reason is not None:
            outcome = ("TIMEOUT" if "past" in reason else "BROKEN"), reason
        else:
            outcome = "SURVIVED", test
            for each in test.split():
                start = time.time()
                result, detail = simulate(copy, bench, each, os.path.join(build, f"{ident}_{each.replace(':', '_')}.log"))
                times["sim"] = times.get("sim", 0) + time.time() - start
                if result == "FAIL":
                    outcome = "KILLED", f"{each} {detail}"
                    break
                if result != "PASS":
                    outcome = result, detail
                    break
    shutil.rmtree(copy, ignore_errors=True)
    times["row"] = time.time() - times["row"]
    return outcome, times


class Slots:
    """Job slots of the make jobserver in MAKEFLAGS, or a fixed count without one."""

    def __init__(self, count):
        # The make recipe that started this script holds one slot, which the
        # first task takes. Every further task reads a token from the fifo
        # and writes the same byte back when it ends.
        auth = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(auth.group(1), os.O_RDWR | os.O_NONBLOCK) if auth else None
        self.own = 1 if self.fifo is not None else count
        self.ready = threading.Condition()

    def take(self):
        while True:
            with self.ready:
                if self.own:
                    self.own -= 1
                    return None
                if self.fifo is None:
                    self.ready.wait()
                    continue
            if select.select([self.fifo], [], [], 1)[0]:
                try:
                    return os.read(self.fifo, 1)
                except BlockingIOError:
                    pass

    def give(self, token):
        if token:
            os.write(self.fifo, token)
            return
        with self.ready:
            self.own += 1
            self.ready.notify()


def in_slot(slots, token, task, *args):
    try:
        return task(*args)
    finally:
        slots.give(token)


def show(times):
    return " ".join(f"{key} {value:.0f} s" for key, value in times.items())


def run(tree_build, only, parallel, jobs):
    begin = time.time()
    build = os.path.abspath(os.path.join(tree_build, "mutants"))
    rows = []
    for block in BLOCKS.values():
        if os.path.exists(block["table"]):
            rows += [row.split("\t") for row in open(block["table"]).read().splitlines()[1:]]
    rows = [row for row in rows if not only or re.search(only, row[0] + " " + row[1])]
    os.makedirs(build, exist_ok=True)

    # Tests per bench, in table order
    tests = {}
    for row in rows:
        if re.match(r"\w+:\w+:\d+( |$)", row[5]):
            for test in row[5].split():
                bench = test.split(":")[0]
                if test not in tests.setdefault(bench, []):
                    tests[bench].append(test)
    for bench in tests:
        TOPS[bench] = make(".", tree_build, "-s", f"print-top-{bench}").stdout.strip()
    base_copy = os.path.join(build, "base")
    copy_tree(base_copy)

    # Every test must pass on the unmutated copy for a kill to count. Each
    # task waits for a free slot before it starts, the unmutated top-level
    # benches first.
    counts = {}
    results = []
    slots = Slots(parallel)
    order = sorted(tests, key=lambda bench: bench not in TOP_LEVEL)
    ordered = sorted(rows, key=lambda row: (row[5].split(":")[0] not in TOP_LEVEL,
                                            not row[5].startswith(("eqy:", "sby:"))))
    with concurrent.futures.ThreadPoolExecutor(max(1, len(order) + len(ordered))) as pool:
        built = threading.Condition()
        done = {}
        checks = {}
        for bench in order:
            checks[bench] = pool.submit(in_slot, slots, slots.take(), run_base, bench,
                                        tests[bench], build, jobs, built, done)

        # A row waits for the unmutated build and tests of its bench. The
        # build's objects are then in ccache for the row's own build, and the
        # rows whose test ran longest start first.
        def ready(row):
            bench = row[5].split(":")[0]
            return bench not in tests or bench in done

        def expected(row):
            test = row[5].split()[0]
            return done.get(test.split(":")[0], {}).get(test, 0)

        futures = {}
        pending = list(ordered)
        while pending:
            with built:
                built.wait_for(lambda: any(ready(row) for row in pending))
            token = slots.take()
            with built:
                row = max((row for row in pending if ready(row)), key=expected)
            pending.remove(row)
            future = pool.submit(in_slot, slots, token, run_row, row, build, jobs, block_of(row))
            futures[future] = row
        baseline = {}
        for bench in order:
            outcome, times = checks[bench].result()
            baseline.update(outcome)
            print(f"BASELINE   {bench:<10} build {times['build']:.0f} s", flush=True)
            for test in tests[bench]:
                print(f"BASELINE   {outcome[test]:<10} {test} {times[test]:.0f} s", flush=True)
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            (outcome, detail), times = future.result()
            proof = row[5].startswith(("eqy:", "sby:"))
            named = row[5].split() if outcome in ("KILLED", "SURVIVED") and not proof else []
            if any(baseline.get(test) != "PASS" for test in named):
                outcome, detail = "NOBASE", f"{row[5]} fails on the unmutated tree"
            counts[outcome] = counts.get(outcome, 0) + 1
            results.append(((row[0][0], int(row[0][1:])), row, outcome, detail, times))
            print(f"{outcome:<10} {row[0]:<4} {row[1]}:{row[2]} {detail} [{show(times)}]", flush=True)
    shutil.rmtree(base_copy, ignore_errors=True)

    print("Summary")
    for _, row, outcome, detail, times in sorted(results):
        print(f"{row[0]:<4} {outcome:<10} {times.get('row', 0):5.0f} s  {detail}")
    passed = counts.get("KILLED", 0) + counts.get("EQUIVALENT", 0)
    failed = len(rows) - passed - counts.get("WAIVED", 0)
    print(" ".join(f"{counts[k]} {k.lower()}" for k in sorted(counts)))
    if slots.fifo is None:
        print(f"wall time {time.time() - begin:.0f} s, {parallel} rows at a time, {jobs} build jobs each")
    else:
        print(f"wall time {time.time() - begin:.0f} s, rows in the slots of the make jobserver")
    print(f"{passed} passed, {failed} failed")
    return failed == 0


if __name__ == "__main__":
    command = sys.argv[1] if len(sys.argv) > 1 else "run"
    BLOCK = BLOCKS[os.environ.get("MUTANT_BLOCK", "acl")]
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
