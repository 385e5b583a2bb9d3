#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# report.py : cell, slack and routing summary of the flow runs
# -----------------------------------------------------------------------------

import argparse
import json
import math
import re
import sys
from collections import Counter
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
CELL_SUFFIX = "_ASAP7_75t_R"
CORNERS = ("WC", "BC")

# Hard blocks of a hierarchical layout count as macros
BLOCKS = set()

# Units of each block in print order, each also holding the modules below it
# that are no unit. The top comes last.
UNITS = {
    "kvr_top": ("kvr_cnu_lanes", "kvr_cnu", "kvr_rot", "kvr_csr", "kvr_ingest", "kvr_egress",
                "kvr_sched", "kvr_sched_fetch", "kvr_sched_issue", "kvr_sched_wback",
                "kvr_sched_verdict", "kvr_wram", "kvr_top"),
    "kvr_bps_top": ("kvr_bps_csr", "kvr_bps_ingest", "kvr_bps_metric", "kvr_bps_window",
                    "kvr_bps_track", "kvr_bps_derot", "kvr_bps_egress", "kvr_bps_top"),
    "kvr_frm_top": ("kvr_frm_csr", "kvr_frm_tx", "kvr_frm_switch", "kvr_frm_lane",
                    "kvr_frm_deskew", "kvr_frm_deframe", "kvr_frm_egress", "kvr_frm_top"),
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
            elif name.endswith(CELL_SUFFIX) or is_macro(name):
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


def is_macro(name):
    return name.startswith(MACRO_PREFIXES) or name in BLOCKS


def split(cells):
    macros = {name: cell for name, cell in cells.items() if is_macro(name)}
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
        if count < 1:
            fail(f"no module of unit {unit} in the hierarchical run")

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
UNTIMED_PORT = re.compile(r"untimed port (\S+) (\w+) (max|min)")
UNTIMED = re.compile(r"ports untimed (\d+)")
CHECK_SETUP = re.compile(r"check_setup (clean|warnings)")
PERIOD = re.compile(r"clock (\S+) period ([\d.]+)")
SLACK = re.compile(r"(\w+) (setup|hold) ws (-?[\d.e+]+) wns (-?[\d.e+]+) tns (-?[\d.e+]+) "
                   r"negative ([01]) timed ([01])")

# The stated clock, 320 MHz, in picoseconds
CLOCK_PERIODS = {"clk_i": 3125.0}


def corner_report(path):
    nets = None
    untimed = None
    check_setup = None
    periods = {}
    slack = {}
    negative = []
    for line in read(path).splitlines():
        if match := NETS.fullmatch(line):
            nets = (int(match.group(1)), int(match.group(2)))
        elif UNTIMED_PORT.fullmatch(line):
            continue
        elif match := UNTIMED.fullmatch(line):
            untimed = int(match.group(1))
        elif match := CHECK_SETUP.fullmatch(line):
            check_setup = match.group(1)
        elif match := PERIOD.fullmatch(line):
            periods[match.group(1)] = float(match.group(2))
        elif match := SLACK.fullmatch(line):
            corner, check = match.group(1, 2)
            if match.group(7) != "1":
                fail(f"no path timed for {check} at {corner} in {path}")
            slack[corner, check] = tuple(map(float, match.group(3, 4, 5)))
            if match.group(6) == "1":
                negative.append((corner, check))
        else:
            fail(f"unparsed line in {path}: {line!r}")
    if nets is None:
        fail(f"no net count in {path}")
    if untimed is None or check_setup is None:
        fail(f"no port or constraint check in {path}")
    if periods != CLOCK_PERIODS:
        fail(f"clocks {periods} in {path}, expected {CLOCK_PERIODS}")
    missing = [f"{c} {k}" for c in CORNERS for k in ("setup", "hold") if (c, k) not in slack]
    if missing:
        fail(f"no slack for {', '.join(missing)} in {path}")
    return nets, slack, negative, untimed, check_setup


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

    if failing:
        fail(f"{len(failing)} setup paths with negative slack")


ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*"
                     r"Peak memory: (\d+)KB\.")


def step_usage(path):
    usage = None
    for line in read(path).splitlines():
        if match := ELAPSED.fullmatch(line.strip()):
            hours, minutes, seconds, memory = match.groups()
            usage = (int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds),
                     int(memory) / 2**20)
    if usage is None:
        fail(f"no elapsed time or peak memory in {path}")
    return usage


def layout_row(reports, logs):
    route = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = metrics(logs / "6_report.json", [
        "finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
        "finish__design__instance__count__macros", "finish__design__core__area",
        "finish__timing__setup__ws", "finish__timing__hold__ws"])
    drc = drc_count(reports / "5_route_drc.rpt")
    (routed, unrouted), slack, negative, untimed, check_setup = \
        corner_report(reports / "6_finish_corners.rpt")
    route_time, route_memory = step_usage(logs / "5_2_route.log")

    if drc != route["detailedroute__route__drc_errors"]:
        fail(f"{drc} violations in the DRC report, the router counted "
             f"{route['detailedroute__route__drc_errors']}")
    for check in ("setup", "hold"):
        worst = min(slack[corner, check][1] for corner in CORNERS)
        flow = min(0.0, final[f"finish__timing__{check}__ws"])
        if abs(worst - flow) > SLACK_TOLERANCE:
            fail(f"worst {check} slack {worst} ps differs from the flow's {flow} ps")

    return {
        "routed": routed, "unrouted": unrouted, "drc": drc, "slack": slack,
        "negative": negative, "untimed": untimed, "check_setup": check_setup,
        "cells": final["finish__design__instance__count__stdcell"],
        "area": float(final["finish__design__instance__area__stdcell"]),
        "macros": final["finish__design__instance__count__macros"],
        "core": float(final["finish__design__core__area"]),
        "route_time": route_time, "route_memory": route_memory,
    }


# One row per layout, blocks before the top that holds them. Each corner and
# check gives the worst slack and the total negative slack.
LAYOUT_COLUMNS = (
    ("routed", 8), ("unrouted", 9), ("DRC", 6),
    *((f"{check} {corner} (ps)", 17) for corner in CORNERS for check in ("setup", "hold")),
    ("cells", 8), ("cell um2", 10), ("macros", 7), ("core um2", 10),
    ("route min", 10), ("route GB", 9))


def layout_summary(args):
    rows = [(name, layout_row(Path(reports), Path(logs))) for name, reports, logs in args.run]
    width = max(len("layout"), *(len(name) for name, _ in rows)) + 2

    print(f"{'layout':<{width}}" + "".join(f"{title:>{size}}" for title, size in LAYOUT_COLUMNS))
    print("-" * (width + sum(size for _, size in LAYOUT_COLUMNS)))
    for name, row in rows:
        values = [str(row["routed"]), str(row["unrouted"]), str(row["drc"])]
        for corner in CORNERS:
            for check in ("setup", "hold"):
                worst, _, tns = row["slack"][corner, check]
                values.append(f"{worst:+.1f} / {tns:.1f}")
        values += [str(row["cells"]), f"{row['area']:.1f}", str(row["macros"]),
                   f"{row['core']:.1f}", f"{row['route_time'] / 60:.1f}",
                   f"{row['route_memory']:.1f}"]
        print(f"{name:<{width}}" + "".join(f"{value:>{size}}" for value, (_, size)
                                            in zip(values, LAYOUT_COLUMNS)))

    # Release criteria of every layout
    misses = []
    for name, row in rows:
        if row["unrouted"]:
            misses.append(f"{name}: {row['unrouted']} unrouted nets")
        if row["drc"]:
            misses.append(f"{name}: {row['drc']} router DRC violations")
        for corner, check in row["negative"]:
            worst = row["slack"][corner, check][0]
            misses.append(f"{name}: {check} slack {worst:+.3f} ps at {corner}")
        if row["untimed"]:
            misses.append(f"{name}: {row['untimed']} ports without a min or max path "
                          "(6_finish_corners.rpt)")
        if row["check_setup"] != "clean":
            misses.append(f"{name}: check_setup warnings (6_finish_corners.log)")
    if misses:
        fail("release criteria missed: " + "; ".join(misses))


# =============================================================================
# DRC census
# =============================================================================

DRC_BOX = re.compile(r"\s+bbox = \( *(-?[\d.]+), *(-?[\d.]+) *\) - "
                     r"\( *(-?[\d.]+), *(-?[\d.]+) *\) on Layer (\S+)")
DISTANCE_BINS = (0.5, 1.0, 2.0, 3.0, 5.0, 10.0, 20.0, float("inf"))
GRID_STEP = 2.0
SEARCH_RINGS = 8


def markers(path):
    found = []
    rule = None
    for line in read(path).splitlines():
        if line.startswith("violation type: "):
            rule = line.split(": ", 1)[1].strip()
        elif match := DRC_BOX.fullmatch(line):
            if rule is None:
                fail(f"marker without a rule in {path}")
            x0, y0, x1, y1 = map(float, match.group(1, 2, 3, 4))
            found.append((rule, match.group(5), (x0 + x1) / 2, (y0 + y1) / 2))
            rule = None
        elif not DRC_DETAIL.fullmatch(line):
            fail(f"unparsed line in {path}: {line!r}")
    return found


def instances(path):
    macros, cells = [], []
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) != 7:
            fail(f"unparsed line in {path}: {line!r}")
        name, master, kind = fields[:3]
        box = tuple(map(float, fields[3:]))
        (macros if kind == "BLOCK" else cells).append((name, master, box))
    if not cells or not macros:
        fail(f"no cells or no macros in {path}")
    return macros, cells


def distance(x, y, box):
    return math.hypot(max(box[0] - x, 0.0, x - box[2]), max(box[1] - y, 0.0, y - box[3]))


def cell_type(name, master):
    if name.startswith("hold"):
        return "hold buffer"
    return re.sub(r"(x\d+\w*)?_ASAP7_75t_\w+$", "", master)


def distance_bin(value):
    return next(limit for limit in DISTANCE_BINS if value <= limit)


def nearest_cell(grid, x, y):
    column, row = int(x // GRID_STEP), int(y // GRID_STEP)
    best, best_distance = None, float("inf")
    for ring in range(SEARCH_RINGS):
        for i in range(column - ring, column + ring + 1):
            for j in range(row - ring, row + ring + 1):
                if max(abs(i - column), abs(j - row)) != ring:
                    continue
                for cell in grid.get((i, j), ()):
                    value = distance(x, y, cell[2])
                    if value < best_distance:
                        best, best_distance = cell, value
        if best is not None and best_distance <= ring * GRID_STEP:
            break
    return best


def drc_census(args):
    found = markers(args.reports / "5_route_drc.rpt")
    macros, cells = instances(args.reports / "5_instances.txt")
    grid = {}
    for cell in cells:
        x0, y0, x1, y1 = cell[2]
        for i in range(int(x0 // GRID_STEP), int(x1 // GRID_STEP) + 1):
            for j in range(int(y0 // GRID_STEP), int(y1 // GRID_STEP) + 1):
                grid.setdefault((i, j), []).append(cell)

    rules, types, bins = Counter(), Counter(), Counter()
    for rule, layer, x, y in found:
        rules[rule, layer] += 1
        cell = nearest_cell(grid, x, y)
        types[cell_type(cell[0], cell[1]) if cell else "no cell nearby"] += 1
        bins[distance_bin(min(distance(x, y, macro[2]) for macro in macros))] += 1

    placed, placed_bins = Counter(), Counter()
    for name, master, box in cells:
        placed[cell_type(name, master)] += 1
        x, y = (box[0] + box[2]) / 2, (box[1] + box[3]) / 2
        placed_bins[distance_bin(min(distance(x, y, macro[2]) for macro in macros))] += 1

    print(f"{'violations':<32}{len(found):>16}")
    print(f"\n{'rule':<24}{'layer':<8}{'count':>16}")
    for (rule, layer), count in rules.most_common():
        print(f"  {rule:<22}{layer:<8}{count:>16}")
    print(f"\n{'nearest cell type':<32}{'count':>16}{'placed':>10}")
    for kind, count in types.most_common(args.top):
        print(f"  {kind:<30}{count:>16}{placed[kind]:>10}")
    print(f"\n{'distance to a macro (um)':<32}{'count':>16}{'placed':>10}")
    low = 0.0
    for limit in DISTANCE_BINS:
        label = f"{low:g} to {limit:g}" if limit != float("inf") else f"over {low:g}"
        print(f"  {label:<30}{bins[limit]:>16}{placed_bins[limit]:>10}")
        low = limit


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    synth = commands.add_parser("synth")
    synth.add_argument("--reports", required=True, type=Path)
    synth.add_argument("--units", type=Path)
    synth.add_argument("--top", default="kvr_top", choices=sorted(UNITS))
    synth.add_argument("--zmax", type=int, help="decoder ZMax, for the cells per lane")
    synth.add_argument("--blocks", nargs="*", default=[], help="hard blocks, counted as macros")
    layout = commands.add_parser("layout")
    layout.add_argument("--run", required=True, nargs=3, action="append",
                        metavar=("NAME", "REPORTS", "LOGS"))
    drc = commands.add_parser("drc")
    drc.add_argument("--reports", required=True, type=Path)
    drc.add_argument("--top", default=15, type=int)
    args = parser.parse_args()

    if args.command == "synth":
        BLOCKS.update(args.blocks)
        synth_summary(args)
    elif args.command == "layout":
        layout_summary(args)
    else:
        drc_census(args)


if __name__ == "__main__":
    main()
