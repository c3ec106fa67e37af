#!/usr/bin/env python3
"""Per-unit table of a hierarchical synthesis: synth_units.py SYNTH_STAT"""
import glob
import os
import re
import sys

SRAM_LIBS = "ihp-sg13g2/libs.ref/sg13g2_sram/lib"


def macro_areas(names):
    # The report rounds a cell type's area to three digits, so macro areas
    # come from the typical Liberty files instead.
    areas = {}
    for name in names:
        pattern = os.path.join(os.environ["PDK_ROOT"], SRAM_LIBS, f"{name}_typ_*.lib")
        files = glob.glob(pattern)
        if len(files) != 1:
            sys.exit(f"synth_units.py: no single Liberty file for {name} ({pattern})")
        with open(files[0]) as lib:
            match = re.search(r"^\s*area\s*:\s*([0-9.]+)", lib.read(), re.M)
        if not match:
            sys.exit(f"synth_units.py: no area in {files[0]}")
        areas[name] = float(match.group(1))
    return areas


def read_modules(path):
    modules = {}
    name = None
    with open(path) as stat:
        for line in stat:
            header = re.match(r"^=== (\S+) ===$", line)
            if header:
                name = header.group(1)
                if name == "design":
                    name = None
                    continue
                modules[name] = {"cells": 0, "types": {}, "area": None}
                continue
            if name is None:
                continue
            count = re.match(r"^\s+(\d+)\s+\S+\s+(cells|sg13g2_\w+|RM_\w+)$", line)
            if count:
                number, kind = int(count.group(1)), count.group(2)
                if kind == "cells":
                    modules[name]["cells"] = number
                else:
                    modules[name]["types"][kind] = number
                continue
            area = re.match(r"^\s+Chip area for (?:top )?module '\\(\S+)': ([0-9.]+)$", line)
            if area:
                if area.group(1) != name:
                    sys.exit(f"synth_units.py: area of {area.group(1)} inside {name}")
                modules[name]["area"] = float(area.group(2))
                name = None
    if "cec_top" not in modules:
        sys.exit(f"synth_units.py: no cec_top in {path}")
    for module, figures in modules.items():
        if figures["area"] is None:
            sys.exit(f"synth_units.py: no chip area for {module}")
        listed = sum(figures["types"].values())
        if listed != figures["cells"]:
            sys.exit(f"synth_units.py: {module} lists {listed} cells of {figures['cells']}")
    return modules


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__.split(": ", 1)[1])
    modules = read_modules(sys.argv[1])
    macros = macro_areas(sorted({kind for m in modules.values() for kind in m["types"] if kind.startswith("RM_")}))

    # Units are the instances of cec_top, named as in cec_adapt$cec_top.u_adapt.
    units = {}
    for module, figures in modules.items():
        match = re.match(r"^(cec_\w+)\$cec_top\.u_(\w+)(\.|$)", module)
        if module == "cec_top":
            continue
        if not match:
            sys.exit(f"synth_units.py: {module} is in no unit")
        unit = f"cec_{match.group(2)}"
        if match.group(3) == "" and match.group(1) != unit:
            sys.exit(f"synth_units.py: instance u_{match.group(2)} is a {match.group(1)}")
        total = units.setdefault(unit, {"cells": 0, "area": 0.0, "macro_area": 0.0, "macros": 0, "flops": 0,
                                        "buffers": 0, "kinds": {}})
        total["cells"] += figures["cells"]
        total["area"] += figures["area"]
        for kind, number in figures["types"].items():
            total["kinds"][kind] = total["kinds"].get(kind, 0) + number
            if kind in macros:
                total["macros"] += number
                total["macro_area"] += number * macros[kind]
            elif re.match(r"sg13g2_s?df", kind):
                total["flops"] += number
            elif kind.startswith("sg13g2_buf_"):
                total["buffers"] += number

    top = {key: sum(unit[key] for unit in units.values()) for key in
           ("cells", "area", "macro_area", "macros", "flops", "buffers")}
    top["kinds"] = {}
    for unit in units.values():
        for kind, number in unit["kinds"].items():
            top["kinds"][kind] = top["kinds"].get(kind, 0) + number
    if top["cells"] != sum(m["cells"] for m in modules.values()):
        sys.exit("synth_units.py: cells outside the units")

    # The sums must agree with the report's own totals for the top.
    with open(sys.argv[1]) as stat:
        text = stat.read()
    area = re.search(r"Chip area for top module '\\cec_top': ([0-9.]+)", text)
    cells = re.search(r"=== design hierarchy ===.*?^\s+(\d+)\s+\S+\s+cells$", text, re.S | re.M)
    if not area or not cells:
        sys.exit("synth_units.py: no totals for cec_top")
    if abs(float(area.group(1)) - top["area"]) > 1.0 or int(cells.group(1)) != top["cells"]:
        sys.exit(f"synth_units.py: units sum to {top['cells']} cells, {top['area']:.1f} um2, "
                 f"the report gives {cells.group(1)} and {area.group(1)}")

    # Unit table, largest area first
    rows = sorted(units.items(), key=lambda item: -item[1]["area"]) + [("cec_top", top)]
    heading = ["Unit", "Cells", "Area (mm²)", "Of which macros", "Flip-flops"]
    lines = []
    for name, unit in rows:
        macro_area = f"{unit['macro_area'] / 1e6:.2f}" if unit["macros"] else "0"
        lines.append([name, f"{unit['cells']:,}", f"{unit['area'] / 1e6:.2f}", macro_area, f"{unit['flops']:,}"])
    widths = [max(len(row[i]) for row in lines + [heading]) for i in range(len(heading))]
    rule = " ".join("=" * width for width in widths)
    print(rule)
    print(" ".join(text.ljust(width) for text, width in zip(heading, widths)).rstrip())
    print(rule)
    for line in lines:
        print(" ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    print(rule)

    # Whole-engine figures
    print()
    print(f"cells {top['cells']:,}, buffers {top['buffers']:,}, flip-flops {top['flops']:,}, macros {top['macros']}")
    for kind in sorted(macros):
        print(f"  {top['kinds'].get(kind, 0)} of {kind}")
    print(f"area {top['area'] / 1e6:.2f} mm², of which macros {top['macro_area'] / 1e6:.2f} mm²")
    others = sorted(kind for kind in top["kinds"] if kind.startswith("sg13g2_dl"))
    if others:
        print("latches or delay cells: " + ", ".join(f"{top['kinds'][kind]} {kind}" for kind in others))


if __name__ == "__main__":
    main()
