#!/usr/bin/env python3
"""Merge the coverage data of the last make test and check it per RTL module."""

import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
LOGS = "build/logs"
DATA = "build/cov"
EXCLUSIONS = "dv/coverage/exclusions.txt"
RTL = "rtl"

# Tests outside Verilator (C code only, or Icarus) write no coverage data
NO_DATA = re.compile(r"^(model-test|echo-.*|unit-afe_if)$")

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def collect(errors, notes):
    """Data files of every test of the last run, with the run's results checked."""
    listing = os.path.join(LOGS, "tests.txt")
    if not os.path.exists(listing):
        errors.append(f"no test list {listing}, make test has not run")
        return []
    with open(listing) as handle:
        tests = [line.split()[0] for line in handle if line.strip()]
    files = []
    for test in tests:
        result = os.path.join(LOGS, f"{test}.result")
        status = "missing"
        if os.path.exists(result):
            with open(result) as handle:
                fields = handle.read().split()
            status = fields[0] if fields else "empty"
        data = os.path.join(DATA, f"{test}.dat")
        if NO_DATA.match(test) and status in ("pass", "known"):
            continue
        # A known failure ended normally on its listed checks alone
        if status == "known":
            if os.path.exists(data) and os.path.getmtime(data) >= os.path.getmtime(listing):
                files.append(data)
                notes.append(f"{test}: known failure, its data is merged")
            else:
                notes.append(f"{test}: known failure, wrote no coverage data, left out")
            continue
        if status != "pass":
            errors.append(f"{test}: result {status}")
            continue
        if not os.path.exists(data):
            errors.append(f"{test}: passed but wrote no coverage data {data}")
        elif os.path.getmtime(data) < os.path.getmtime(listing):
            errors.append(f"{test}: coverage data {data} is older than the run")
        else:
            files.append(data)
    return files


def check_format(path, errors):
    """verilator_coverage skips lines it cannot read, so every input is checked first."""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not RECORD.match(line) and not (number == 1 and line.startswith("# SystemC::Coverage")):
                errors.append(f"{path}:{number}: unparsed line: {line[:80]}")
                return


def merge(files, target, errors):
    for path in files:
        check_format(path, errors)
    command = ["verilator_coverage", "--write", target, *files]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        errors.append("verilator_coverage failed: " + (done.stderr or done.stdout).strip())
        return False
    return True


def read_points(path, errors):
    points = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = RECORD.match(line)
            if not match:
                errors.append(f"{path}:{number}: unparsed line: {line[:80]}")
                continue
            fields = {}
            for pair in match.group(1).split("\x01")[1:]:
                key, _, value = pair.partition("\x02")
                fields[key] = value
            if not {"t", "f", "l", "page"} <= fields.keys():
                errors.append(f"{path}:{number}: record without type, file, line or page")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def covered_lines(point):
    lines = set()
    for part in point.get("S", "").split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines or {int(point["l"])}


def read_exclusions(path, errors):
    exclusions = {}
    if not os.path.exists(path):
        errors.append(f"no exclusions file {path}")
        return exclusions
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or not fields[1].isdigit():
                errors.append(f"{path}:{number}: expected module, line and reason")
                continue
            exclusions[(fields[0], int(fields[1]))] = fields[2].strip()
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    errors, notes = [], []
    files = collect(errors, notes)
    merged = os.path.join(DATA, "merged.dat")
    points = []
    if files and merge(files, merged, errors):
        points = read_points(merged, errors)
    elif not files:
        errors.append("no coverage data to merge")

    modules = sorted(os.path.splitext(os.path.basename(name))[0]
                     for name in glob.glob(os.path.join(RTL, "*.v")))
    exclusions = read_exclusions(EXCLUSIONS, errors)
    used = set()

    # Points of one source line and column are summed over every instance and
    # parameter set, whose pages Verilator names apart (cec_ram_1p__W18_D180).
    merged_points = {}
    for point in points:
        key = (point["f"], point["l"], point.get("n", ""), point["t"], point.get("o", ""))
        if key in merged_points:
            merged_points[key]["count"] += point["count"]
        else:
            merged_points[key] = dict(point)

    # Lines and branches of each RTL module, one module per file
    line_state = {module: {} for module in modules}
    branches = {module: [0, 0] for module in modules}
    covers = []
    for point in merged_points.values():
        source = point["f"]
        module = os.path.splitext(os.path.basename(source))[0]
        if point["t"] == "user":
            covers.append(point)
            continue
        if module not in line_state or os.path.dirname(source) != RTL:
            continue
        start = int(point["l"])
        if (module, start) in exclusions:
            used.add((module, start))
            continue
        if point["t"] == "line":
            for line in covered_lines(point):
                if (module, line) in exclusions:
                    used.add((module, line))
                    continue
                state = line_state[module]
                state[line] = state.get(line, True) and point["count"] > 0
        elif point["t"] == "branch":
            branches[module][1] += 1
            branches[module][0] += point["count"] > 0
        else:
            errors.append(f"{source}:{start}: unknown coverage type {point['t']}")

    for key in sorted(set(exclusions) - used):
        errors.append(f"exclusion {key[0]} line {key[1]} matches no coverage point")

    print(f"{'module':<18} {'lines':>13} {'%':>7} {'branches':>13} {'%':>7}  result")
    low = []
    for module in modules:
        state = line_state[module]
        line_hit, line_total = sum(state.values()), len(state)
        branch_hit, branch_total = branches[module]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        ok = line_pct >= TARGET and branch_pct >= TARGET
        if not ok:
            low.append(module)
        if line_total + branch_total == 0:
            print(f"{module:<18} {'no statements':>13}")
            continue
        print(f"{module:<18} {line_hit:>6}/{line_total:<6} {line_pct:6.1f}% "
              f"{branch_hit:>6}/{branch_total:<6} {branch_pct:6.1f}%  {'ok' if ok else 'LOW'}")
    print(f"{len(exclusions)} exclusions, {len(files)} data files")

    # Cover points of the bound checkers
    missed = 0
    print("cover points:")
    for point in sorted(covers, key=lambda p: (p["f"], int(p["l"]))):
        name = point.get("o", "cover")
        where = f"{os.path.basename(point['f'])}:{point['l']}"
        print(f"  {point['count']:>10}  {where:<28} {name}")
        if point["count"] == 0:
            missed += 1
    if not covers:
        errors.append("no cover points in the data")
    if missed:
        errors.append(f"{missed} cover points never hit")
    if low:
        errors.append(f"under {TARGET:.0f}%: {' '.join(low)}")

    for note in notes:
        print("note: " + note)
    for error in errors:
        print("coverage: " + error)
    print("coverage: " + ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
