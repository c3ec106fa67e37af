#!/usr/bin/env python3
"""One-line RTL mutants: draw the table once, then run each row against its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
CI_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.txt")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
SURVIVORS = os.path.join(ROOT, "dv", "mutants", "survivors.txt")
WORK = os.path.join(ROOT, "build", "mutants")

COUNT = 30
WORKERS = max(1, (os.cpu_count() or 2) // 2)
JOBS_PER_RUN = 2
SEED = "crocus-ec mutants"

# Units and the test that stands behind each one's mutants
UNITS = {
    "ctrl": ("control", "top-commit"),
    "sched": ("control", "unit-sched"),
    "afe_if": ("control", "top-random"),
    "out_mon": ("control", "top-backpressure"),
    "row_seq": ("control", "unit-coef_store"),
    "coef_store": ("data", "unit-coef_store"),
    "hist_store": ("data", "top-random"),
    "ff_array": ("data", "top-random"),
    "fb_state": ("data", "top-random"),
    "fb_slicer": ("data", "top-random"),
    "adapt": ("data", "unit-adapt"),
}

# Sub-module files that belong to a unit
ALIASES = {"fb_phase": "fb_slicer", "fb_capture": "fb_slicer"}

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("drop-not", r"!(?=[\w(])", ""),
    ("arith-to-logic-shift", r">>>", ">>"),
]

SKIP = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|"
    r"`|function|endfunction|assert|cover|\.)"
)


def unit_of(path):
    name = os.path.basename(path)
    if not name.startswith("cec_") or not name.endswith(".v"):
        return None
    stem = name[4:-2]
    if stem in ALIASES:
        return ALIASES[stem]
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return None


def code_part(line):
    return line.split("//", 1)[0]


def operators_for(text):
    found = []
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            found.append((name, pattern, replacement))
    return found


def eligible_lines():
    lines = {"control": [], "data": []}
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        unit = unit_of(name)
        if unit is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, line in enumerate(handle, 1):
                text = code_part(line.rstrip("\n"))
                if not text.strip() or SKIP.match(text):
                    continue
                if operators_for(text):
                    lines[UNITS[unit][0]].append(f"{path}:{number}")
    return lines


def shuf(items, count):
    seed_file = os.path.join(WORK, "seed")
    os.makedirs(WORK, exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write((SEED * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def draw(_args):
    if os.path.exists(TABLE):
        sys.exit(f"{TABLE} exists; the table is drawn once and later draws only add rows")
    lines = eligible_lines()
    rows = []
    for kind in ("control", "data"):
        for place in shuf(lines[kind], COUNT // 2):
            path, number = place.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            options = operators_for(code_part(text))
            name, pattern, replacement = options[zlib.crc32(place.encode()) % len(options)]
            new = re.sub(pattern, replacement, code_part(text), count=1) + text[len(code_part(text)):]
            unit = unit_of(path)
            rows.append((unit, kind, path, number, name, text.strip(), new.strip(), UNITS[unit][1]))
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree\n")
        handle.write("# id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\n")
        for index, row in enumerate(rows, 1):
            handle.write(f"M{index:02d}\t" + "\t".join(str(field) for field in row) + "\n")
    print(f"drew {len(rows)} mutants into {os.path.relpath(TABLE, ROOT)}")


def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            keys = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
            rows.append(dict(zip(keys, fields)))
    return rows


def read_list(path):
    entries = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, _, reason = line.strip().partition(" ")
                    entries[key] = reason
    return entries


def make(tree, target, timeout):
    try:
        done = subprocess.run(
            ["make", "--no-print-directory", f"JOBS={JOBS_PER_RUN}", target],
            cwd=tree,
            capture_output=True,
            text=True,
            timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return "timeout"
    return "ok" if done.returncode == 0 else "fail"


def run_one(row, timeout):
    tree = os.path.join(WORK, row["id"])
    if os.path.exists(tree):
        shutil.rmtree(tree)
    files = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    for name in files:
        source = os.path.join(ROOT, name)
        if os.path.isfile(source):
            target = os.path.join(tree, name)
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy2(source, target)

    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        text = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        return "line gone"
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(text)

    build = make(tree, row["test"] + "-build", timeout)
    if build != "ok":
        return "no build"
    result = make(tree, row["test"], timeout)
    if result == "fail":
        return "killed"
    if result == "timeout":
        return "timeout"
    return "survived"


def run(args):
    rows = read_table()
    ci_units = read_list(CI_UNITS)
    waivers = read_list(WAIVERS)
    known = read_list(SURVIVORS)
    if args.ci:
        rows = [row for row in rows if row["unit"] in ci_units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        print("mutants: no rows selected")
        return 0 if args.ci and not ci_units else 1
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=WORKERS) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), rows))
    for row, result in zip(rows, results):
        if result == "survived" and row["id"] in waivers:
            result = "waived"
        elif result == "survived" and row["id"] in known:
            result = "survived (listed)"
        counts[result] = counts.get(result, 0) + 1
        print(f"{row['id']} {row['unit']:<10} {row['test']:<18} {result}")
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    bad = sum(counts.get(name, 0) for name in ("survived", "timeout"))
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    runner = sub.add_parser("run")
    runner.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
    runner.add_argument("--timeout", type=int, default=900)
    runner.add_argument("--only", help="comma-separated mutant ids")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
