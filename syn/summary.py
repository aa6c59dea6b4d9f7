#!/usr/bin/env python3
import re
import sys

UNITS = ["u_issue", "u_unpack", "u_add", "u_hold", "u_mul", "u_div", "u_elem", "u_cvt", "u_round", "u_retire",
         "u_lsq"]


def unit_of(name):
    for unit in UNITS:
        if name.startswith(unit + "/") or name.startswith(unit + "."):
            return unit
    return "vdf_top"


def main(folder):
    worst = {}
    with open(f"{folder}/timing.rpt") as handle:
        for line in handle:
            match = re.match(r"^(\S+)/D \(\S+\)\s+(-?\d+)\s+(-?\d+)\s+(-?\d+)", line)
            if match:
                unit = unit_of(match.group(1))
                slack = int(match.group(4))
                if unit not in worst or slack < worst[unit][0]:
                    worst[unit] = (slack, match.group(1))
    cells = {unit: 0 for unit in UNITS}
    area = {unit: 0.0 for unit in UNITS}
    current = None
    with open(f"{folder}/reports/asap7/vdf_top/base/synth_stat.txt") as handle:
        for line in handle:
            match = re.match(r"^=== (\S+) ===", line)
            if match:
                current = match.group(1)
                continue
            match = re.match(r"^\s+(\d+)\s+(\S+) cells$", line)
            if match and current and "$vdf_top." in current:
                unit = current.split("$vdf_top.")[1].split(".")[0]
                cells[unit] += int(match.group(1))
                area[unit] += float(match.group(2))
                current = None
    print("| Unit | Cells | Area (um^2) | Worst setup slack (ps) | Endpoint |")
    print("|---|---|---|---|---|")
    for unit in UNITS:
        slack, endpoint = worst.get(unit, ("", ""))
        print(f"| {unit} | {cells[unit]} | {area[unit]:.0f} | {slack} | {endpoint} |")
    print(f"| total | {sum(cells.values())} | {sum(area.values()):.0f} | "
          f"{min(value[0] for value in worst.values())} | |")


if __name__ == "__main__":
    main(sys.argv[1])
