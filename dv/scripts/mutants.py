#!/usr/bin/env python3
# ============================================================================
# mutants.py
# Draw one-line RTL faults, run each against its test
# ============================================================================
# These are deliberate test bugs. Each is applied to a copy of the tree in
# the build folder, never to the product.

import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
TESTS = "dv/mutants/tests.txt"
HEADER = "id\tfile\tline\told\tnew\ttest\n"
CONTROL_UNITS = {"frontend", "update", "csr", "common"}
SKIP_UNITS = {"pkg", "top", "include", "models", "lint"}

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


def candidates(unit_class):
    """Logic lines of the units of one class, outside assertions and declarations."""
    lines = []
    for unit in sorted(os.listdir("rtl")):
        if unit in SKIP_UNITS or not os.path.isdir(os.path.join("rtl", unit)):
            continue
        if ("control" if unit in CONTROL_UNITS else "data") != unit_class:
            continue
        for name in sorted(os.listdir(os.path.join("rtl", unit))):
            if not name.endswith(".sv"):
                continue
            path = os.path.join("rtl", unit, name)
            depth = 0
            for number, text in enumerate(open(path).read().split("\n"), 1):
                stripped = text.strip()
                in_macro = depth > 0 or stripped.startswith("`")
                depth = max(0, depth + text.count("(") - text.count(")")) if in_macro else 0
                if in_macro or stripped.startswith("//") or "rst_ni" in text:
                    continue
                if re.match(r"(logic|input|output|parameter|localparam|typedef|import)\b", stripped):
                    continue
                if mutate(text) is not None:
                    lines.append((path, number, text))
    return lines


def draw(count, seed):
    tests = dict(line.split()[:2] for line in open(TESTS) if line.strip() and not line.startswith("#"))
    rows = open(TABLE).read().splitlines()[1:] if os.path.exists(TABLE) else []
    drawn = {(row.split("\t")[1], row.split("\t")[2]) for row in rows}
    next_id = max([int(row.split("\t")[0][1:]) for row in rows], default=0) + 1
    out = []
    for unit_class in ("control", "data"):
        pool = [c for c in candidates(unit_class) if (c[0], str(c[1])) not in drawn]
        listing = "\n".join(f"{p}\t{n}" for p, n, _ in pool) + "\n"
        picked = subprocess.run(
            ["bash", "-c", f"shuf -n {count // 2} --random-source=<(yes {seed})"],
            input=listing, capture_output=True, text=True, check=True).stdout.split("\n")
        index = {(p, str(n)): t for p, n, t in pool}
        for entry in filter(None, picked):
            path, number = entry.split("\t")
            text = index[(path, number)]
            unit = path.split("/")[1]
            out.append(f"m{next_id}\t{path}\t{number}\t{text}\t{mutate(text)}\t{tests[unit]}\n")
            next_id += 1
    with open(TABLE, "a") as table:
        if not rows:
            table.write(HEADER)
        table.writelines(out)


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


def run(build, only):
    killed, survived = 0, 0
    for row in open(TABLE).read().splitlines()[1:]:
        ident, path, number, old, new, test = row.split("\t")
        if only and not re.search(only, ident + " " + path):
            continue
        copy = os.path.join(build, ident)
        shutil.rmtree(copy, ignore_errors=True)
        os.makedirs(copy)
        for item in ("rtl", "dv", "sw", "Makefile"):
            (shutil.copytree if os.path.isdir(item) else shutil.copy)(item, os.path.join(copy, item))
        lines = open(path).read().split("\n")
        if lines[int(number) - 1] != old:
            print(f"GONE {ident} {path}:{number}")
            continue
        lines[int(number) - 1] = new
        open(os.path.join(copy, path), "w").write("\n".join(lines))
        proof = os.path.join("dv/mutants/eqy", ident + ".eqy")
        if os.path.exists(proof):
            config = open(proof).read().replace("@ROOT@", os.getcwd())
            config = config.replace("@GOLD@", os.path.abspath(path))
            config = config.replace("@GATE@", os.path.abspath(os.path.join(copy, path)))
            for tag, base in (("@GOLD_F@", os.getcwd()), ("@GATE_F@", os.path.abspath(copy))):
                listing = os.path.join(copy, tag.strip("@").lower() + ".f")
                open(listing, "w").write("\n".join(file_list(base, "rtl/macl.f")) + "\n")
                config = config.replace(tag, os.path.abspath(listing))
            open(os.path.join(copy, "proof.eqy"), "w").write(config)
            proved = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=copy, capture_output=True).returncode == 0
            print(f"{'EQUIVALENT' if proved else 'SURVIVED'} {ident} {path}:{number} eqy", flush=True)
            killed, survived = killed + proved, survived + (not proved)
            continue
        if test.startswith("waived"):
            print(f"WAIVED {ident} {path}:{number} {test}", flush=True)
            continue
        bench = test.split(":")[0]
        make = ["make", "-C", copy, "--no-print-directory", "BUILD=build"]
        if subprocess.run(make + [f"bench-{bench}"], capture_output=True).returncode != 0:
            print(f"BROKEN {ident} (does not build)")
            continue
        result = subprocess.run(make + ["test", f"TESTS_FILTER=^{test}$"], capture_output=True, text=True)
        if result.returncode != 0 and "\n0 passed, 1 failed" in result.stdout:
            print(f"KILLED {ident} {path}:{number} {test}", flush=True)
            killed += 1
        else:
            print(f"SURVIVED {ident} {path}:{number} {test}", flush=True)
            survived += 1
        shutil.rmtree(copy, ignore_errors=True)
    print(f"{killed} passed, {survived} failed")
    return survived == 0


if __name__ == "__main__":
    command = sys.argv[1] if len(sys.argv) > 1 else "run"
    if command == "draw":
        draw(int(sys.argv[2]) if len(sys.argv) > 2 else 30, sys.argv[3] if len(sys.argv) > 3 else "20261220")
    elif command == "run":
        sys.exit(0 if run(os.environ.get("BUILD", "build") + "/mutants", os.environ.get("ONLY", "")) else 1)
    else:
        sys.exit("usage: mutants.py draw [count] [seed] | run")
