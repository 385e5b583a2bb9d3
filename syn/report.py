#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# report.py : cell, slack and routing summary of the flow runs
# -----------------------------------------------------------------------------

import argparse
import json
import re
import sys
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
CELL_SUFFIX = "_ASAP7_75t_R"
CORNERS = ("WC", "BC")

# Units of each block in print order, each also holding the modules below it
# that are no unit. The top comes last.
UNITS = {
    "kvr_top": ("kvr_cnu_lanes", "kvr_cnu", "kvr_rot", "kvr_csr", "kvr_ingest", "kvr_egress",
                "kvr_sched", "kvr_sched_fetch", "kvr_sched_issue", "kvr_sched_wback",
                "kvr_sched_verdict", "kvr_wram", "kvr_top"),
    "kvr_bps_top": ("kvr_bps_csr", "kvr_bps_ingest", "kvr_bps_metric", "kvr_bps_window",
                    "kvr_bps_track", "kvr_bps_derot", "kvr_bps_egress", "kvr_bps_top"),
}

# Slack in picoseconds may differ from the flow's own figure by rounding
SLACK_TOLERANCE = 0.1


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


# =============================================================================
# Cell statistics
# =============================================================================

STAT_HEADING = re.compile(r"=== (.+) ===$")
STAT_ROW = re.compile(r"\s*(\d+)\s+(-|[-+.\dE]+)\s+(\S+)$")
STAT_OTHER = re.compile(
    r"|Found gzip magic in file .*|\d+\. Printing statistics\."
    r"|\s*\+-+(Local )?Count.*|\s*\|.*"
    r"|\s*(\d+|-)\s+-\s+(wires|wire bits|public wires|public wire bits|ports|port bits"
    r"|memories|memory bits|processes|submodules)"
    r"|\s*Chip area for (top )?module '.+': [\d.]+"
    r"|\s*of which used for sequential elements: [\d.]+ \(([\d.]+|-?nan)%\)")


def statistics(path):
    modules = {}
    module = None
    for line in read(path).splitlines():
        heading = STAT_HEADING.fullmatch(line)
        row = STAT_ROW.fullmatch(line)
        if heading:
            module = modules.setdefault(heading.group(1), {"total": 0, "cells": {}})
        elif STAT_OTHER.fullmatch(line):
            continue
        elif row and module is not None:
            count, area, name = int(row.group(1)), row.group(2), row.group(3)
            if name == "cells":
                module["total"] = count
            elif name.endswith(CELL_SUFFIX) or name.startswith(MACRO_PREFIXES):
                cell = module["cells"].setdefault(name, [0, 0.0])
                cell[0] += count
                cell[1] += float(area)
        else:
            fail(f"unparsed line in {path}: {line!r}")

    # The hierarchy summary repeats the cells of every module once
    summary = modules.pop("design hierarchy", None)
    if not modules:
        fail(f"no module section in {path}")
    for name, module in modules.items():
        if module["total"] != sum(n for n, _ in module["cells"].values()):
            fail(f"cell list of {name} does not add up to its total in {path}")
    if summary and summary["total"] != sum(m["total"] for m in modules.values()):
        fail(f"module totals do not add up to the hierarchy total in {path}")
    return modules


def split(cells):
    macros = {name: cell for name, cell in cells.items() if name.startswith(MACRO_PREFIXES)}
    standard = [cell for name, cell in cells.items() if name not in macros]
    return (sum(n for n, _ in standard), sum(a for _, a in standard),
            sum(n for n, _ in macros.values()), macros)


# Hierarchical module names carry the instance path after the module name
def unit_split(modules, units_of_block):
    kinds = {}
    for name in modules:
        kind, _, path = name.partition("$")
        kinds[path or kind] = kind
    for unit in units_of_block:
        count = list(kinds.values()).count(unit)
        if count != 1:
            fail(f"{count} modules of unit {unit} in the hierarchical run, expected one")

    units = {unit: {} for unit in units_of_block}
    for name, module in modules.items():
        kind, _, path = name.partition("$")
        parts = (path or kind).split(".")
        owners = [kinds.get(".".join(parts[:n])) for n in range(len(parts), 0, -1)]
        owner = next((kind for kind in owners if kind in units_of_block), None)
        if owner is None:
            fail(f"module {name} lies outside every unit")
        for cell, (count, area) in module["cells"].items():
            total = units[owner].setdefault(cell, [0, 0.0])
            total[0] += count
            total[1] += area
    return units


# =============================================================================
# Synthesis timing
# =============================================================================

PATH_LINE = re.compile(
    r"|-+|Fanout\s+Delay\s+Time\s+Description|(Startpoint|Endpoint|Path Group|Path Type|Corner): \S+( \(.+\))?"
    r"|\s+\(.+\)|\s*(\d+\s+)?(-?[\d.]+\s+){1,2}([v^]\s+)?\S.*")


def setup_paths(path):
    text = read(path)
    for line in text.splitlines():
        if not PATH_LINE.fullmatch(line):
            fail(f"unparsed line in {path}: {line!r}")

    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"^Endpoint: (\S+)", block, flags=re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, flags=re.M)
        corner = re.search(r"^Corner: (\S+)", block, flags=re.M)
        if not (end and slack):
            fail(f"unreadable path in {path}")
        if corner and corner.group(1) != "WC":
            continue
        paths.append((float(slack.group(1)), start, end.group(1)))
    if not paths:
        fail(f"no setup path in {path}")
    return sorted(paths)


# =============================================================================
# Layout reports
# =============================================================================

def metrics(path, names):
    try:
        values = json.loads(read(path))
    except json.JSONDecodeError as error:
        fail(f"unreadable metrics {path}: {error}")
    missing = [name for name in names if name not in values]
    if missing:
        fail(f"missing metrics {', '.join(missing)} in {path}")
    return {name: values[name] for name in names}


DRC_DETAIL = re.compile(r"\s+(srcs|bbox|comment|congestion information)\b.*")


def drc_count(path):
    count = 0
    for line in read(path).splitlines():
        if line.startswith("violation type: "):
            count += 1
        elif not (count and DRC_DETAIL.fullmatch(line)):
            fail(f"unparsed line in {path}: {line!r}")
    return count


NETS = re.compile(r"nets routed (\d+) unrouted (\d+)")
SLACK = re.compile(r"(\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)")


def corner_report(path):
    nets = None
    slack = {}
    for line in read(path).splitlines():
        if match := NETS.fullmatch(line):
            nets = (int(match.group(1)), int(match.group(2)))
        elif match := SLACK.fullmatch(line):
            slack[match.group(1), match.group(2)] = (float(match.group(3)), float(match.group(4)))
        else:
            fail(f"unparsed line in {path}: {line!r}")
    if nets is None:
        fail(f"no net count in {path}")
    missing = [f"{c} {k}" for c in CORNERS for k in ("setup", "hold") if (c, k) not in slack]
    if missing:
        fail(f"no slack for {', '.join(missing)} in {path}")
    return nets, slack


# =============================================================================
# Summaries
# =============================================================================

def row(label, value):
    text = f"{value:.1f}" if isinstance(value, float) else str(value)
    print(f"{label:<32}{text:>16}")


def synth_summary(args):
    modules = statistics(args.reports / "synth_stat.txt")
    if len(modules) != 1:
        fail("statistics of a hierarchical netlist, expected one flat module")
    cells, area, macro_count, macros = split(next(iter(modules.values()))["cells"])
    if not cells:
        fail("no standard cell in the statistics report")
    paths = setup_paths(args.reports / "1_synth_timing.rpt")

    row("standard cells", cells)
    row("standard cell area (um2)", area)
    if args.zmax:
        row("cells per lane", cells / args.zmax)
    row("macros", macro_count)
    for name in sorted(macros):
        row(f"  {name}", macros[name][0])
    row("worst setup slack WC (ps)", paths[0][0])

    failing = [path for path in paths if path[0] < 0]
    if failing:
        print("failing paths (slack ps, startpoint, endpoint)")
        for slack, start, end in failing:
            print(f"  {slack:>9.1f}  {start}  {end}")
    else:
        print("no failing setup path")

    if args.units:
        units_of_block = UNITS[args.top]
        units = unit_split(statistics(args.units / "synth_stat.txt"), units_of_block)
        print(f"\n{'hierarchical run':<32}{'cells':>16}{'area (um2)':>12}{'macros':>8}")
        totals = [0, 0.0, 0]
        for unit in units_of_block:
            unit_cells, unit_area, unit_macros, _ = split(units[unit])
            label = f"{unit} own logic" if unit == args.top else unit
            print(f"  {label:<30}{unit_cells:>16}{unit_area:>12.1f}{unit_macros:>8}")
            totals = [totals[0] + unit_cells, totals[1] + unit_area, totals[2] + unit_macros]
        print(f"  {'total':<30}{totals[0]:>16}{totals[1]:>12.1f}{totals[2]:>8}")
        print(f"  {'flat run':<30}{cells:>16}{area:>12.1f}{macro_count:>8}")


def layout_summary(args):
    route = metrics(args.logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = metrics(args.logs / "6_report.json", [
        "finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
        "finish__design__instance__count__macros", "finish__design__core__area",
        "finish__timing__setup__ws", "finish__timing__hold__ws"])
    drc = drc_count(args.reports / "5_route_drc.rpt")
    (routed, unrouted), slack = corner_report(args.reports / "6_finish_corners.rpt")

    if drc != route["detailedroute__route__drc_errors"]:
        fail(f"{drc} violations in the DRC report, the router counted "
             f"{route['detailedroute__route__drc_errors']}")
    for check in ("setup", "hold"):
        worst = min(slack[corner, check][0] for corner in CORNERS)
        flow = min(0.0, final[f"finish__timing__{check}__ws"])
        if abs(worst - flow) > SLACK_TOLERANCE:
            fail(f"worst {check} slack {worst} ps differs from the flow's {flow} ps")

    row("routed nets", routed)
    row("unrouted nets", unrouted)
    row("router DRC violations", drc)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            wns, tns = slack[corner, check]
            row(f"{check} WNS / TNS {corner} (ps)", f"{wns:.1f} / {tns:.1f}")
    row("standard cells", final["finish__design__instance__count__stdcell"])
    row("standard cell area (um2)", float(final["finish__design__instance__area__stdcell"]))
    row("macros", final["finish__design__instance__count__macros"])
    row("core area (um2)", float(final["finish__design__core__area"]))


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    synth = commands.add_parser("synth")
    synth.add_argument("--reports", required=True, type=Path)
    synth.add_argument("--units", type=Path)
    synth.add_argument("--top", default="kvr_top", choices=sorted(UNITS))
    synth.add_argument("--zmax", type=int, help="decoder ZMax, for the cells per lane")
    layout = commands.add_parser("layout")
    layout.add_argument("--reports", required=True, type=Path)
    layout.add_argument("--logs", required=True, type=Path)
    args = parser.parse_args()

    if args.command == "synth":
        synth_summary(args)
    else:
        layout_summary(args)


if __name__ == "__main__":
    main()
