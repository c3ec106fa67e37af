#!/usr/bin/env python3
"""Judge a test run against the known-failures list."""

import fnmatch
import re
import sys

KNOWN = "dv/known_failures.txt"

TARGET_LINE = re.compile(r"^([\w.=-]+(?: [\w.=-]+)*): (\S.*)$")
CHECK_LINE = re.compile(r"^ {2,}(\S.*)$")
MAKE_ERROR = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[.*\] Error (\d+)$")

# Output kinds of the listed make targets
KINDS = [
    (re.compile(r"^((syn-)?top-\S+|(bringup|longrun|loopstep)-full|echo-rtl)$"), "testbench"),
    (re.compile(r"^echo(-default|-256)?$"), "echo"),
    (re.compile(r"^bringup-seeds$"), "seeds"),
    (re.compile(r"^loop-(run|window)( LOOP_LIST=\w+)?$"), "loop-run"),
]

TB_ERROR = re.compile(r"^\[\d+\] ERROR (.*)$")
TB_RESULT = re.compile(r"^(PASS|FAIL) \S+ seed \d+: (.*)$")
TB_FAILED = re.compile(r"^(\d+) of (\d+) checks failed$")

# The report's $fatal, whose message is "test failed"
TB_FATAL = re.compile(r"^\[\d+\] %Fatal: cec_tb_env\.svh:\d+: Assertion failed in \S+\.report: test failed$"
                      r"|^%Error: \S*cec_tb_env\.svh:\d+: Verilog \$stop$")
SIM_MESSAGE = re.compile(r"^(\[\d+\] )?%(Error|Fatal)")

SEED_LINE = re.compile(r"^bringup-seeds: seed (\d+): (.*)$")

ECHO_ROW = re.compile(r"^(\S+) +(\d+) PAM-(\d+) +\S+ +\S+ +\S+ +\S+ (pass|FAIL)( \(saturated\))?$")
ECHO_CHECK = re.compile(r"^FAIL (\S+ \d+ PAM-\d+): (.*)$")
ECHO_SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed \(")

LOOP_FAILED = re.compile(r"^loop_run\.sh \w+: (\d+) cases failed:$")
LOOP_PASSED = re.compile(r"^loop_run\.sh \w+: all cases passed$")


def read_list(path, errors):
    """Targets of the list, each with its reason and check patterns."""
    entries = {}
    target = None
    try:
        handle = open(path)
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return entries
    with handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            head = TARGET_LINE.match(line)
            check = CHECK_LINE.match(line)
            if head:
                target = head.group(1)
                if target in entries:
                    errors.append(f"{path}:{number}: {target} is listed twice")
                elif kind_of(target) is None:
                    errors.append(f"{path}:{number}: no output parser for {target}")
                entries[target] = {"reason": head.group(2), "checks": []}
            elif check and target is not None:
                entries[target]["checks"].append(check.group(1))
            else:
                errors.append(f"{path}:{number}: expected 'target: reason' or an indented check")
    for target, entry in entries.items():
        if not entry["checks"]:
            errors.append(f"{path}: {target} lists no check")
    return entries


def kind_of(target):
    for pattern, kind in KINDS:
        if pattern.match(target):
            return kind
    return None


def testbench_checks(lines, problems, where=""):
    """Failed checks of one top-level testbench run, and whether it ended on its own report."""
    checks = []
    results = []
    for line in lines:
        error = TB_ERROR.match(line)
        result = TB_RESULT.match(line)
        if error:
            checks.append(error.group(1))
        elif result:
            results.append(result)
        elif SIM_MESSAGE.match(line) and not TB_FATAL.match(line):
            problems.append(f"{where}simulator message: {line}")
    if len(results) != 1:
        problems.append(f"{where}{len(results)} PASS or FAIL lines, want one")
        return checks
    result = results[0]
    failed = TB_FAILED.match(result.group(2))
    if result.group(1) == "PASS":
        if checks:
            problems.append(f"{where}PASS with {len(checks)} failed checks")
    elif not failed:
        problems.append(f"{where}ended without its report: {result.group(0)}")
    elif int(failed.group(1)) != len(checks):
        problems.append(f"{where}{failed.group(1)} checks failed and {len(checks)} printed")
    return checks


def seeds_checks(lines, problems):
    """Failed checks of make bringup-seeds, each named by its seed."""
    per_seed = {}
    for line in lines:
        seed_line = SEED_LINE.match(line)
        if seed_line:
            per_seed.setdefault(seed_line.group(1), []).append(seed_line.group(2))
    if not per_seed:
        problems.append("no seed results")
    checks = []
    for seed, seed_lines in sorted(per_seed.items(), key=lambda item: int(item[0])):
        for check in testbench_checks(seed_lines, problems, f"seed {seed}: "):
            checks.append(f"seed {seed}: {check}")
    return checks


def echo_checks(lines, problems):
    rows = {}
    checks = []
    summary = None
    for line in lines:
        row = ECHO_ROW.match(line)
        check = ECHO_CHECK.match(line)
        if row:
            rows[f"{row.group(1)} {row.group(2)} PAM-{row.group(3)}"] = row.group(4)
        elif check:
            checks.append(check.group(0)[len("FAIL "):])
            if rows.get(check.group(1)) != "FAIL":
                problems.append(f"check of a case that did not fail: {line}")
        elif ECHO_SUMMARY.match(line):
            summary = ECHO_SUMMARY.match(line)
        elif line.startswith("echo_run:"):
            problems.append(line)
    failed_rows = [case for case, result in rows.items() if result == "FAIL"]
    for case in failed_rows:
        if not any(check.startswith(case + ":") for check in checks):
            problems.append(f"{case} failed without a check line")
    if summary is None:
        problems.append("no summary line")
    elif int(summary.group(2)) != len(failed_rows) or int(summary.group(1)) + len(failed_rows) != len(rows):
        problems.append(f"summary '{summary.group(0)}' does not count the {len(rows)} cases")
    return checks


def loop_run_checks(lines, problems):
    checks = []
    count = None
    passed = False
    for number, line in enumerate(lines):
        failed = LOOP_FAILED.match(line)
        if failed:
            count = int(failed.group(1))
            checks = [case[2:] for case in lines[number + 1:number + 1 + count] if case.startswith("  ")]
        elif LOOP_PASSED.match(line):
            passed = True
        elif line.startswith("loop_run.sh"):
            problems.append(line)
    if count is None and not passed:
        problems.append("no summary line")
    elif count is not None and len(checks) != count:
        problems.append(f"{count} cases failed and {len(checks)} listed")
    return checks


PARSERS = {"testbench": testbench_checks, "seeds": seeds_checks, "echo": echo_checks, "loop-run": loop_run_checks}


def judge(target, log, status, entries):
    """Verdict on one run: pass, known or fail, with the reasons of a fail."""
    entry = entries.get(target)
    if entry is None:
        return ("pass", []) if status == 0 else ("fail", [f"exit status {status}"])
    if status == 0:
        return "fail", ["passed, so its known-failures entry is stale"]
    if status == 124 or status >= 128:
        return "fail", [f"exit status {status}"]
    try:
        with open(log, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return "fail", [f"{log}: {error.strerror}"]

    # One recipe failed, with the exit status 1 of a run that ended on its report. Without make the
    # status is the run's own.
    problems = []
    codes = [int(match.group(1)) for match in map(MAKE_ERROR.match, lines) if match] or [status]
    if codes != [1]:
        problems.append(f"exit status {', '.join(map(str, codes))} from the run, want 1")

    checks = PARSERS[kind_of(target)](lines, problems)
    if not checks and not problems:
        problems.append("no failed check in the output")
    for check in checks:
        if not any(fnmatch.fnmatchcase(check, pattern) for pattern in entry["checks"]):
            problems.append(f"failed check not in the list: {check}")
    for pattern in entry["checks"]:
        if not any(fnmatch.fnmatchcase(check, pattern) for check in checks):
            problems.append(f"listed check did not fail: {pattern}")
    return ("fail", problems) if problems else ("known", [])


def main():
    errors = []
    usage = "usage: known_failures.py check | judge TARGET LOG STATUS"
    if len(sys.argv) == 2 and sys.argv[1] == "check":
        read_list(KNOWN, errors)
        for error in errors:
            print(error)
        return 1 if errors else 0
    if len(sys.argv) != 5 or sys.argv[1] != "judge" or not sys.argv[4].isdigit():
        print(usage, file=sys.stderr)
        return 2
    entries = read_list(KNOWN, errors)
    if errors:
        print("fail " + "; ".join(errors))
        return 1
    verdict, reasons = judge(sys.argv[2], sys.argv[3], int(sys.argv[4]), entries)
    print(verdict + (" " + "; ".join(reasons) if reasons else ""))
    return 1 if verdict == "fail" else 0


if __name__ == "__main__":
    sys.exit(main())
