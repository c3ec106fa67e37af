#!/usr/bin/env python3
"""Check layout runs and print one line per unit run."""

import json
import re
import sys
from pathlib import Path

SIGNOFF_LINE = re.compile(
    r"^(?:(setup|hold) (slow|fast) (-?\d+\.\d+)|(nets|unrouted|delay_cells) (\d+)|die (\d+(?:\.\d+)?) (\d+(?:\.\d+)?)"
    r"|power (VDD|VSS) ([01])|reference (-?\d+\.\d+) (-?\d+\.\d+))$"
)
RUN_LINE = re.compile(
    r"^(?:started (?P<started>\S+) stop finish|flow (?P<flow>\d+) minutes (?P<minutes>\d+)|signoff (?P<signoff>\d+)"
    r"|commit (?P<commit>[0-9a-f]{40}) (?P<tree>clean|modified))$"
)
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
WORST_SLACK = re.compile(r"^worst slack (max|min) (-?\d+\.\d+)$")
DESIGN_AREA = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
HOLD_REPAIR = re.compile(r"^\[INFO RSZ-00(?:32\] Inserted (\d+) hold buffers|33\] No hold violations found)\.$", re.M)
PARAMETERS = re.compile(r"^parameters (.+) defines (.+)$")
NEEDED = ["setup slow", "hold slow", "setup fast", "hold fast", "nets", "unrouted", "delay_cells", "reference", "die",
          "power VDD", "power VSS"]


class Failure(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise Failure(f"missing {path}")
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def parse_run(path):
    run = {}
    for line in read_lines(path):
        match = RUN_LINE.match(line)
        if not match:
            raise Failure(f"unparsed line in {path}: {line}")
        fields = {name: value for name, value in match.groupdict().items() if value is not None}
        if run.keys() & fields.keys():
            raise Failure(f"repeated line in {path}: {line}")
        run.update(fields)
    if "commit" not in run:
        raise Failure("run record has no commit")
    return run


def parse_signoff(path):
    figures = {}
    for line in read_lines(path):
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise Failure(f"unparsed line in {path}: {line}")
        if match.group(1):
            figures[f"{match.group(1)} {match.group(2)}"] = float(match.group(3))
        elif match.group(4):
            figures[match.group(4)] = int(match.group(5))
        elif match.group(6):
            figures["die"] = (float(match.group(6)), float(match.group(7)))
        elif match.group(8):
            figures[f"power {match.group(8)}"] = int(match.group(9))
        else:
            figures["reference"] = (float(match.group(10)), float(match.group(11)))
    missing = [key for key in NEEDED if key not in figures]
    if missing:
        raise Failure(f"{path} has no {', '.join(missing)}")
    return figures


def parameters(path):
    found = [match.groups() for match in map(PARAMETERS.match, read_lines(path)) if match]
    if not found:
        raise Failure(f"no parameters in {path}")
    return "parameters {} defines {}".format(*found[-1])


def hold_buffers(path):
    if not path.is_file():
        raise Failure(f"missing {path}")
    results = HOLD_REPAIR.findall(path.read_text())
    if not results:
        raise Failure(f"no hold repair result in {path}")
    return sum(int(count or 0) for count in results)


def route_violations(path):
    counts = VIOLATIONS.findall(path.read_text()) if path.is_file() else []
    if not counts:
        raise Failure(f"no violation count in {path}")
    return int(counts[-1])


def finish_report(path):
    # The flow's own worst setup slack over both corners, to cross-check ours
    lines = read_lines(path)
    if "finish report_worst_slack" not in lines:
        raise Failure(f"{path} has no report_worst_slack section")
    section = lines[lines.index("finish report_worst_slack") + 1:]
    slacks = []
    for text in section:
        if text.startswith("="):
            break
        match = WORST_SLACK.match(text)
        if match and match.group(1) == "max":
            slacks.append(float(match.group(2)))
        elif not text.startswith("-"):
            raise Failure(f"unparsed line in {path}: {text}")
    if len(slacks) != 1:
        raise Failure(f"{path} has no worst setup slack")
    return slacks[0]


def design_area(path):
    for line in reversed(read_lines(path)):
        match = DESIGN_AREA.match(line)
        if match:
            return float(match.group(1)), float(match.group(2))
    raise Failure(f"no design area in {path}")


def cell_count(path):
    if not path.is_file():
        raise Failure(f"missing {path}")
    metrics = json.loads(path.read_text())
    # Fill cells are not counted, macros are
    if "finish__design__instance__count" not in metrics:
        raise Failure(f"no instance count in {path}")
    return int(metrics["finish__design__instance__count"])


def check_unit(folder):
    # A run at other parameters is in unit.tag
    unit = folder.name.split(".")[0]
    base = ("ihp-sg13g2", unit, "base")
    reports = folder.joinpath("reports", *base)
    logs = folder.joinpath("logs", *base)

    run = parse_run(folder / "run.txt")
    print(f"{folder.name:24} commit {run['commit'][:10]} {run['tree']}, {parameters(folder / 'sources.sha1')}")
    if "flow" not in run:
        stages = sorted(logs.glob("*.log"), key=lambda path: path.stat().st_mtime)
        last = stages[-1].name.split(".")[0] if stages else "synthesis"
        raise Failure(f"run not finished, last step {last}")
    if run["flow"] != "0":
        raise Failure(f"flow failed (exit {run['flow']}) after {run['minutes']} minutes")
    if run.get("signoff") != "0":
        raise Failure("sign-off report failed")

    figures = parse_signoff(reports / "pnr_signoff.rpt")
    figures["drc"] = route_violations(logs / "5_2_route.log")
    figures["area"], figures["utilization"] = design_area(logs / "6_report.log")
    figures["cells"] = cell_count(logs / "6_report.json")
    figures["minutes"] = int(run["minutes"])
    figures["hold buffers"] = [hold_buffers(logs / f"{step}.log") for step in ("4_1_cts", "5_1_grt")]

    # The flow prints two decimals
    flow_setup = finish_report(reports / "6_finish.rpt")
    ours = min(figures["setup slow"], figures["setup fast"])
    if abs(flow_setup - ours) > 0.006:
        raise Failure(f"worst setup slack {ours} differs from the flow's {flow_setup}")

    problems = []
    for key in ("setup slow", "hold slow", "setup fast", "hold fast"):
        if figures[key] < 0:
            problems.append(f"{key} slack {figures[key]:.3f}")
    if figures["unrouted"]:
        problems.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        problems.append(f"{figures['drc']} DRC violations")
    for net in ("VDD", "VSS"):
        if not figures[f"power {net}"]:
            problems.append(f"{net} grid not connected")
    return figures, problems


def main():
    # Each argument is one run folder or a folder of runs (build/pnr)
    if len(sys.argv) < 2:
        print("usage: pnr_check.py RUN_OR_BUILD_PNR...")
        return 1
    folders = []
    for root in map(Path, sys.argv[1:]):
        if (root / "run.txt").is_file():
            folders.append(root)
            continue
        found = sorted(path for path in root.glob("*") if path.is_dir())
        if not found:
            print(f"pnr_check: no runs in {root}")
            return 1
        folders += found

    failed = 0
    review = 0
    print(f"{'unit':24} {'cells':>7} {'die um':>10} {'area um2':>10} {'util':>5} {'setup slow':>10} {'hold fast':>9} "
          f"{'setup fast':>10} {'hold slow':>9} {'delay cells':>12} {'hold bufs cts+grt':>17} "
          f"{'reference early/late':>20} {'drc':>4} {'unrouted':>8} {'min':>4}  result")
    for folder in folders:
        try:
            figures, problems = check_unit(folder)
        except Failure as error:
            failed += 1
            print(f"{folder.name:24} FAIL {error}")
            continue
        if problems:
            failed += 1
        result = "FAIL " + ", ".join(problems) if problems else "pass"

        # Not a failure, but such a unit is looked at again
        share = figures["delay_cells"] / figures["cells"]
        if share > 0.1:
            review += 1
            result += ", REVIEW delay cells over a tenth of the cells"

        die = "{:.0f}x{:.0f}".format(*figures["die"])
        delay = f"{figures['delay_cells']} {share:.1%}"
        buffers = "{}+{}".format(*figures["hold buffers"])
        reference = "{:.3f}/{:.3f}".format(*figures["reference"])
        print(f"{folder.name:24} {figures['cells']:>7} {die:>10} {figures['area']:>10.0f} "
              f"{figures['utilization']:>4.0f}% {figures['setup slow']:>10.3f} {figures['hold fast']:>9.3f} "
              f"{figures['setup fast']:>10.3f} {figures['hold slow']:>9.3f} {delay:>12} {buffers:>17} "
              f"{reference:>20} {figures['drc']:>4} {figures['unrouted']:>8} {figures['minutes']:>4}  {result}")
    print(f"{len(folders) - failed} passed, {failed} failed, {review} to review for hold repair")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
