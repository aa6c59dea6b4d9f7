#!/usr/bin/env python3
import re
import sys

ENDPOINT = re.compile(r"^(\S+) \(\S+\)\s+-?\d+\s+-?\d+\s+(-?\d+) \((?:MET|VIOLATED)\)")
WORST = re.compile(r"^worst slack (max|min) (-?\d+)")
CELLS = re.compile(r"^\s+(\d+)\s+\S+ cells$")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        sys.exit(f"synth summary: missing {path}")


def stat(folder, design):
    text = read(f"{folder}/{design}/reports/asap7/{design}/base/synth_stat.txt")
    hierarchy = text.split("=== design hierarchy ===")
    cells = [int(line.group(1)) for line in map(CELLS.match, hierarchy[-1].splitlines()) if line]
    name = re.escape(design)
    area = (re.search(r"Chip area for top module '\\" + name + r"': ([\d.]+)", text)
            or re.search(r"Chip area for module '\\" + name + r"': ([\d.]+)", text))
    if not cells or not area:
        sys.exit(f"synth summary: no cell count or area for {design}")
    return cells[0], float(area.group(1))


def timing(path):
    text = read(path)
    worst = dict(m.groups() for m in map(WORST.match, text.splitlines()) if m)
    if "max" not in worst or "min" not in worst:
        sys.exit(f"synth summary: no worst slack in {path}")
    endpoints = [m.groups() for m in map(ENDPOINT.match, text.splitlines()) if m]
    if not endpoints:
        sys.exit(f"synth summary: no endpoint table in {path}")
    return int(worst["max"]), int(worst["min"]), endpoints


def main(folder, units):
    top_setup, top_hold, top_endpoints = timing(f"{folder}/timing.rpt")
    in_top = {}
    for name, slack in top_endpoints:
        unit = name.split("/")[0] if "/" in name else "vdf_top"
        if unit not in in_top or int(slack) < in_top[unit][0]:
            in_top[unit] = (int(slack), name)
    print("| Design | Cells | Area (um^2) | Setup slack alone (ps) | Hold slack alone (ps) "
          "| Setup slack in vdf_top (ps) | Worst endpoint in vdf_top |")
    print("|---|---|---|---|---|---|---|")
    total_cells, total_area = 0, 0.0
    for design in units + ["vdf_top"]:
        cells, area = stat(folder, design)
        setup, hold = ("", "") if design == "vdf_top" else timing(f"{folder}/{design}/timing.rpt")[:2]
        instance = "u_" + design[len("vdf_"):] if design != "vdf_top" else "vdf_top"
        slack, endpoint = in_top.get(instance, ("", ""))
        label = design if design != "vdf_top" else "vdf_top (glue, units as black boxes)"
        print(f"| {label} | {cells} | {area:.0f} | {setup} | {hold} | {slack} | {endpoint} |")
        total_cells += cells
        total_area += area
    print(f"| whole block | {total_cells} | {total_area:.0f} | | | {top_setup} (hold {top_hold}) | |")
    if top_setup < 0 or top_hold < 0:
        print("synth: negative slack in vdf_top")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
