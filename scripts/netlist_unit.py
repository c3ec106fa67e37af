#!/usr/bin/env python3
"""Cut one unit out of the whole-engine gate netlist: netlist_unit.py UNIT GATES OUT"""
import re
import sys


def main():
    unit, gates, out = sys.argv[1:4]
    # The flow names every kept module after its instance path, as in
    # cec_adapt$cec_top.u_adapt, and the RTL top needs the unit's own name.
    path = f"$cec_top.u_{unit}"
    top = f"\\cec_{unit}{path}"
    header = re.compile(r"^module (\S+)")
    kept = 0
    keep = False
    with open(gates) as source, open(out, "w") as target:
        for line in source:
            match = header.match(line)
            if match:
                name = match.group(1)
                at = name.find(path)
                rest = name[at + len(path):] if at >= 0 else None
                keep = rest is not None and (rest == "" or rest.startswith("."))
                if keep:
                    kept += 1
                    if name == top:
                        line = line.replace(top, f"cec_{unit}", 1)
            if keep:
                target.write(line)
    if kept == 0:
        sys.exit(f"netlist_unit.py: no module of cec_{unit} in {gates}")
    print(f"netlist_unit.py: cec_{unit}, {kept} modules")


if __name__ == "__main__":
    main()
