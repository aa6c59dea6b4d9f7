#!/usr/bin/env python3
import re
import sys

CORNER = re.compile(r"^corner (WC|BC) (setup|hold) worst (-?\d+) total (-?\d+)$")
ENDPOINT = re.compile(r"^(\S+) \(\S+\)\s+-?\d+\s+-?\d+\s+(-?\d+) \((?:MET|VIOLATED)\)$")
SECTION = re.compile(r"^(max_delay/setup|min_delay/hold) group ")
CELLS = re.compile(r"^\s+(\d+)\s+\S+ cells$")


def read(path, tool="synth summary"):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        sys.exit(f"{tool}: missing {path}")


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


# setup endpoints are listed at WC and hold endpoints at BC
def timing(path, tool="synth summary"):
    slack = {}
    endpoints = {"setup": [], "hold": []}
    section = None
    for line in read(path, tool).splitlines():
        if match := CORNER.match(line):
            corner, check, worst, total = match.groups()
            slack[corner, check] = (int(worst), int(total))
        elif match := SECTION.match(line):
            section = "setup" if match.group(1).startswith("max") else "hold"
        elif section and (match := ENDPOINT.match(line)):
            endpoints[section].append((match.group(1), int(match.group(2))))
    if len(slack) != 4:
        sys.exit(f"{tool}: no slack for both checks at both corners in {path}")
    if not endpoints["setup"] or not endpoints["hold"]:
        sys.exit(f"{tool}: no endpoint tables in {path}")
    return slack, endpoints


def worst_per_unit(endpoints):
    worst = {}
    for name, slack in endpoints:
        unit = name.split("/")[0] if "/" in name else "vdf_top"
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, name)
    return worst


def main(folder, units):
    top_slack, top_endpoints = timing(f"{folder}/timing.rpt")
    setup_in_top = worst_per_unit(top_endpoints["setup"])
    hold_in_top = worst_per_unit(top_endpoints["hold"])
    print("| Design | Cells | Area (um^2) | Setup WC alone (ps) | Hold BC alone (ps) "
          "| Setup WC in vdf_top (ps) | Hold BC in vdf_top (ps) | Worst setup endpoint in vdf_top |")
    print("|---|---|---|---|---|---|---|---|")
    total_cells, total_area = 0, 0.0
    for design in units + ["vdf_top"]:
        cells, area = stat(folder, design)
        setup, hold = "", ""
        if design != "vdf_top":
            slack = timing(f"{folder}/{design}/timing.rpt")[0]
            setup, hold = slack["WC", "setup"][0], slack["BC", "hold"][0]
        instance = "u_" + design[len("vdf_"):] if design != "vdf_top" else "vdf_top"
        top_setup, endpoint = setup_in_top.get(instance, ("", ""))
        top_hold = hold_in_top.get(instance, ("", ""))[0]
        label = design if design != "vdf_top" else "vdf_top (glue, units as black boxes)"
        print(f"| {label} | {cells} | {area:.0f} | {setup} | {hold} | {top_setup} | {top_hold} | {endpoint} |")
        total_cells += cells
        total_area += area
    print(f"| whole block | {total_cells} | {total_area:.0f} | | | | | |")

    print("\n| Whole block | Setup worst (ps) | Setup total (ps) | Hold worst (ps) | Hold total (ps) |")
    print("|---|---|---|---|---|")
    for corner in ("WC", "BC"):
        setup, hold = top_slack[corner, "setup"], top_slack[corner, "hold"]
        print(f"| {corner} | {setup[0]} | {setup[1]} | {hold[0]} | {hold[1]} |")
    if any(worst < 0 for worst, _ in top_slack.values()):
        print("synth: negative slack in vdf_top")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
