#!/usr/bin/env python3
"""One-line RTL mutants: draw the table, keep its lines located, run each row against its test."""

import argparse
import concurrent.futures
import os
import queue
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
MUTANTS = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(MUTANTS, "mutants.tsv")
UNITS = os.path.join(MUTANTS, "units.txt")
CI_UNITS = os.path.join(MUTANTS, "ci_units.txt")
WAIVERS = os.path.join(MUTANTS, "waivers.txt")
SURVIVORS = os.path.join(MUTANTS, "survivors.txt")
FORMAL = os.path.join(ROOT, "dv", "formal")
NO_BUILD = os.path.join(MUTANTS, "no_build.txt")
WORK = os.path.join(ROOT, "build", "mutants")
TEST_LOGS = os.path.join(ROOT, "build", "logs")

COUNT = 30
SEED = "crocus-ec mutants"
KEYS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
# Wall-clock limit of one build, against a hung compiler. A shared machine has
# taken more than half an hour for the top-level build.
BUILD_TIMEOUT = 3600

# Every testbench prints such a line only on its way to a failing exit (a check
# that failed, an assertion, the cycle watchdog), so a mutant's test is stopped
# at the first one instead of running to its end.
FAILURE_LINE = re.compile(r"^(%Error|FAIL|ERROR |\[\d+\] ERROR )")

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


# Tables and lists

def child_cpu():
    """CPU seconds of every finished child process of the runner, builds and tests included."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def read_units():
    units = {}
    with open(UNITS) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                units[fields[0]] = {"class": fields[1], "test": fields[2], "stems": fields[3:]}
    return units


def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            rows.append(dict(zip(KEYS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE) as handle:
        header = [line for line in handle if line.startswith("#")]
    with open(TABLE, "w") as handle:
        handle.writelines(header)
        for row in rows:
            handle.write("\t".join(str(row[key]) for key in KEYS) + "\n")


def read_list(path):
    entries = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, _, reason = line.strip().partition(" ")
                    entries[key] = reason
    return entries


# Line selection

def unit_of(path, units):
    name = os.path.basename(path)
    if not name.startswith("cec_") or not name.endswith(".v"):
        return None
    stem = name[4:-2]
    for unit, info in units.items():
        if stem in info["stems"]:
            return unit
    for unit in sorted(units, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return None


def code_part(line):
    return line.split("//", 1)[0]


def operators_for(text):
    return [op for op in OPERATORS if re.search(op[1], text)]


def eligible_lines(units, taken=()):
    lines = {"control": [], "data": []}
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        unit = unit_of(name, units)
        if unit is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, line in enumerate(handle, 1):
                text = code_part(line.rstrip("\n"))
                if not text.strip() or SKIP.match(text):
                    continue
                place = f"{path}:{number}"
                if operators_for(text) and place not in taken:
                    lines[units[unit]["class"]].append(place)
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


def new_row(place, kind, units):
    path, number = place.rsplit(":", 1)
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.readlines()[int(number) - 1].rstrip("\n")
    options = operators_for(code_part(text))
    name, pattern, replacement = options[zlib.crc32(place.encode()) % len(options)]
    new = re.sub(pattern, replacement, code_part(text), count=1) + text[len(code_part(text)):]
    unit = unit_of(path, units)
    values = [unit, kind, path, number, name, text.strip(), new.strip(), units[unit]["test"]]
    return dict(zip(KEYS[1:], values))


def locate(row, lines):
    """Index of the row's line: its exact old text, nearest the recorded line if repeated."""
    hits = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not hits:
        return None
    recorded = int(row["line"]) - 1
    return min(hits, key=lambda index: (abs(index - recorded), index))


def file_lines(tree, path):
    full = os.path.join(tree, path)
    if not os.path.exists(full):
        return []
    with open(full) as handle:
        return handle.readlines()


def live_places(rows):
    places = {}
    for row in rows:
        index = locate(row, file_lines(ROOT, row["file"]))
        if index is not None:
            places[row["id"]] = f"{row['file']}:{index + 1}"
    return places


# Commands that change the table

def draw(args):
    units = read_units()
    if args.add is None:
        if os.path.exists(TABLE):
            sys.exit("the table exists; it is drawn once and later draws only add rows (draw --add N)")
        with open(TABLE, "w") as handle:
            handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree\n")
            handle.write("# " + "\t".join(KEYS) + "\n")
        rows = []
        wanted = {"control": COUNT // 2, "data": COUNT // 2}
        lines = eligible_lines(units)
    else:
        rows = read_table()
        places = live_places(rows)
        gone = read_list(NO_BUILD)
        live = [row for row in rows if row["id"] in places and row["id"] not in gone]
        half = (len(live) + args.add) // 2
        wanted = {}
        for kind in ("control", "data"):
            have = sum(1 for row in live if row["class"] == kind)
            wanted[kind] = max(0, min(args.add, half - have))
        # An odd total gives the spare row to control
        wanted["control"] += args.add - sum(wanted.values())
        lines = eligible_lines(units, set(places.values()))
    added = []
    for kind in ("control", "data"):
        added += [new_row(place, kind, units) for place in shuf(lines[kind], wanted[kind])]
    for index, row in enumerate(added, len(rows) + 1):
        row["id"] = f"M{index:02d}"
    write_table(rows + added)
    print(f"drew {len(added)} mutants into {os.path.relpath(TABLE, ROOT)}")
    return 0


def relocate(_args):
    rows = read_table()
    moved = 0
    for row in rows:
        index = locate(row, file_lines(ROOT, row["file"]))
        if index is None:
            print(f"{row['id']} {row['file']}:{row['line']} line gone")
        elif index + 1 != int(row["line"]):
            print(f"{row['id']} {row['file']}:{row['line']} -> {index + 1}")
            row["line"] = str(index + 1)
            moved += 1
    write_table(rows)
    print(f"relocate: {moved} rows moved")
    return 0


def apply(args):
    """Write the mutated file of one row into a directory, for the equivalence runs."""
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"no row {args.id}")
    lines = file_lines(ROOT, row["file"])
    index = locate(row, lines)
    if index is None:
        sys.exit(f"{args.id}: line gone")
    mutate(lines, index, row)
    os.makedirs(args.dir, exist_ok=True)
    with open(os.path.join(args.dir, os.path.basename(row["file"])), "w") as handle:
        handle.writelines(lines)
    return 0


def mutate(lines, index, row):
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"


# Running

def project_files():
    return subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()


def make_tree(tree):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    for name in project_files():
        source = os.path.join(ROOT, name)
        if os.path.isfile(source):
            target = os.path.join(tree, name)
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy2(source, target)


def make_env():
    env = dict(os.environ)
    # A parent make's flags and job server do not reach the copies
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(ROOT, "build", "ccache"), CCACHE_BASEDIR=WORK)
    env.setdefault("TMPDIR", "/tmp")
    return env


# Mutants are built exactly as make test builds them, coverage included. The
# testbenches are split into small files, so ccache holds every piece that a
# one-line change leaves alone, and a pass of make test is a pass of the same
# build as the rows use.
def make_command(targets, extra=()):
    return ["make", "--no-print-directory", "JOBS=1", *extra, *targets]


def make(tree, targets, timeout, extra=()):
    start = time.time()
    try:
        done = subprocess.run(make_command(targets, extra), cwd=tree, env=make_env(), capture_output=True,
                              text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", time.time() - start, ""
    return ("ok" if done.returncode == 0 else "fail"), time.time() - start, done.stdout + done.stderr


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait(timeout=10)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_test(tree, test, timeout):
    """Run one test of a mutant and stop it at its first failure line."""
    process = subprocess.Popen(make_command([test]), cwd=tree, env=make_env(), stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace", start_new_session=True)
    first_failure = []

    def watch():
        for line in process.stdout:
            if FAILURE_LINE.match(line):
                first_failure.append(line.strip())
                stop(process)
                break
        process.stdout.close()

    reader = threading.Thread(target=watch, daemon=True)
    reader.start()
    try:
        code = process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        stop(process)
        reader.join()
        return "timeout", ""
    reader.join()
    if first_failure:
        return "fail", first_failure[0]
    return ("ok" if code == 0 else "fail"), ""


def build_of(test):
    return "tb-build" if test.startswith("top-") else test + "-build"


def reusable_result(test):
    """A pass of the same test from make test, newer than every source file."""
    result = os.path.join(TEST_LOGS, f"{test}.result")
    if not os.path.exists(result):
        return None
    with open(result) as handle:
        fields = handle.read().split()
    if len(fields) < 2 or fields[0] != "pass":
        return None
    stamp = os.path.getmtime(result)
    for name in project_files():
        if not name.startswith(("rtl/", "dv/", "sw/", "Makefile")):
            continue
        if name.startswith(("dv/mutants/", "dv/formal/")):
            continue
        if os.path.getmtime(os.path.join(ROOT, name)) > stamp:
            return None
    return float(fields[1])


def baseline(tests, tree, workers):
    """Build every test once in the clean tree and time it; a test that fails there kills nothing."""
    # The two long builds first
    builds = sorted({build_of(test) for test in tests}, key=lambda b: (b not in ("tb-build", "unit-sched-build"), b))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        built = dict(zip(builds, pool.map(lambda b: make(tree, [b], BUILD_TIMEOUT)[0], builds)))
    for name, status in built.items():
        if status != "ok":
            print(f"mutants: {name} on the clean tree: {'build timeout' if status == 'timeout' else 'build error'}")

    def one(test):
        if built[build_of(test)] != "ok":
            return test, None
        seconds = reusable_result(test)
        if seconds is not None:
            return test, seconds
        status, seconds, _ = make(tree, [test], None)
        return test, (seconds if status == "ok" else None)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        return dict(pool.map(one, tests))


def candidates(row):
    """Tests that contain the row's file, shortest first is decided by the caller."""
    tests = []
    for name in sorted(os.listdir(os.path.join(ROOT, "dv", "unit"))):
        listing = os.path.join(ROOT, "dv", "unit", name, "files.f")
        if os.path.exists(listing) and row["file"] in open(listing).read().split():
            tests.append(f"unit-{name}")
    with open(os.path.join(ROOT, "dv", "tests", "top_tests.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                tests.append(f"top-{fields[0]}")
    return tests


def run_mutant(row, tests, trees, times):
    tree = trees.get()
    try:
        path = os.path.join(tree, row["file"])
        lines = file_lines(tree, row["file"])
        original = list(lines)
        index = locate(row, lines)
        if index is None:
            return "line gone", None, "", 0.0
        mutate(lines, index, row)
        with open(path, "w") as handle:
            handle.writelines(lines)
        start = time.time()
        try:
            result, killer, evidence = "survived", None, ""
            built = set()
            for test in tests:
                # -W marks the mutated file as changed, once for each build
                if build_of(test) not in built:
                    status, _, _ = make(tree, [build_of(test)], BUILD_TIMEOUT, ["-W", row["file"]])
                    if status != "ok":
                        result = "no build" if status == "fail" else "build timeout"
                        break
                    built.add(build_of(test))
                limit = max(600.0, 10.0 * times[test])
                status, evidence = run_test(tree, test, limit)
                if status == "fail":
                    result, killer = "killed", test
                    break
                if status == "timeout":
                    result = "timeout"
                    break
            return result, killer, evidence, time.time() - start
        finally:
            with open(path, "w") as handle:
                handle.writelines(original)
    finally:
        trees.put(tree)


def run(args):
    rows = read_table()
    ci_units = read_list(CI_UNITS)
    waivers = read_list(WAIVERS)
    listed = read_list(SURVIVORS)
    equivalent = {name[:-4] for name in os.listdir(FORMAL) if name.endswith(".eqy")}
    no_build = read_list(NO_BUILD)
    if args.ci:
        rows = [row for row in rows if row["unit"] in ci_units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        print("mutants: no rows selected")
        return 1
    for tool in ("ccache", "verilator", "make"):
        if shutil.which(tool) is None:
            print(f"mutants: {tool} is not available")
            return 1
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most two are allowed")
        return 1

    workers = args.workers or len(os.sched_getaffinity(0))
    trees = queue.Queue()
    for number in range(workers):
        tree = os.path.join(WORK, f"w{number}")
        make_tree(tree)
        trees.put(tree)

    # Rows proved equivalent are not simulated, since make equiv holds their
    # proofs, and neither are listed survivors. Rows that do not build have
    # left the table and are neither run nor counted, because some of them
    # never finish elaborating (a loop whose index never reaches its bound).
    simulated = [row for row in rows
                 if row["id"] not in equivalent and row["id"] not in listed and row["id"] not in no_build]
    plans = {}
    for row in simulated:
        plans[row["id"]] = candidates(row) if args.search else [row["test"]]
    needed = sorted({test for plan in plans.values() for test in plan})
    started = time.time()
    times = baseline(needed, os.path.join(WORK, "w0"), workers)
    broken = sorted(test for test, seconds in times.items() if seconds is None)
    for test in broken:
        print(f"mutants: {test} does not build or fails on the clean tree")
    for row_id, plan in plans.items():
        plan = [test for test in plan if times.get(test) is not None]
        plans[row_id] = sorted(plan, key=lambda test: times[test])
    baseline_cpu = child_cpu()
    print(f"mutants: baseline of {len(needed)} tests took {time.time() - started:.0f}s on {workers} workers"
          f" ({baseline_cpu:.0f}s of CPU)")

    def job(row):
        if not plans[row["id"]]:
            return "baseline fails", None, 0.0
        result, killer, evidence, seconds = run_mutant(row, plans[row["id"]], trees, times)
        print(f"  {row['id']} {result}{' by ' + killer if killer else ''} after {seconds:.0f}s"
              f"{': ' + evidence[:100] if evidence else ''}")
        return result, killer, seconds

    # Longest expected runs first
    order = sorted(simulated, key=lambda row: -max([times.get(t) or 0 for t in plans[row["id"]]] or [0]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcome = dict(zip([row["id"] for row in order], pool.map(job, order)))

    counts = {}
    for row in rows:
        if row["id"] in no_build:
            print(f"{row['id']} {row['unit']:<10} {row['test']:<18} {'no build (listed, not run)':<24}")
            continue
        if row["id"] in equivalent:
            result, killer, seconds = "equivalent (make equiv)", None, 0.0
        elif row["id"] in listed:
            result, killer, seconds = "survivor (listed, not run)", None, 0.0
        else:
            result, killer, seconds = outcome[row["id"]]
        if result == "no build":
            result = "no build (not listed)"
        elif result == "survived" and row["id"] in waivers:
            result = "waived"
        test = killer or row["test"]
        note = ""
        if args.search and killer and killer != row["test"]:
            note = f" (table: {row['test']})"
            if args.update:
                row["test"] = killer
        counts[result] = counts.get(result, 0) + 1
        print(f"{row['id']} {row['unit']:<10} {test:<18} {result:<24} {seconds:5.0f}s{note}")
    if args.search and args.update:
        full = {row["id"]: row for row in read_table()}
        for row in rows:
            full[row["id"]]["test"] = row["test"]
        write_table(list(full.values()))
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items())) or "no rows counted"
    skipped = sum(1 for row in rows if row["id"] in no_build)
    if skipped:
        summary += f" ({skipped} listed as no build, not run)"
    print(f"mutants: {summary} in {time.time() - started:.0f}s, rows {child_cpu() - baseline_cpu:.0f}s of CPU")
    bad = sum(count for name, count in counts.items()
              if name in ("survived", "timeout", "build timeout", "baseline fails", "no build (not listed)"))
    return 1 if bad else 0


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    drawer = sub.add_parser("draw", help="draw the table, or add rows to it")
    drawer.add_argument("--add", type=int, help="append N rows, keeping the classes at half each")
    sub.add_parser("relocate", help="rewrite the line numbers of the table from the rows' old text")
    applier = sub.add_parser("apply", help="write one row's mutated file into a directory")
    applier.add_argument("id")
    applier.add_argument("dir")
    runner = sub.add_parser("run")
    runner.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
    runner.add_argument("--only", help="comma-separated mutant ids")
    runner.add_argument("--workers", type=int, help="parallel mutants (default: usable cores)")
    runner.add_argument("--search", action="store_true", help="try every test of the row's file, shortest first")
    runner.add_argument("--update", action="store_true", help="with --search, write the killing test into the table")
    args = parser.parse_args()
    commands = {"draw": draw, "relocate": relocate, "apply": apply, "run": run}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
