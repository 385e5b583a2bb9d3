#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# report.py : cell count and setup slack summary of a synthesis run
# -----------------------------------------------------------------------------

import argparse
import re
import sys
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


# =============================================================================
# Cell counts
# =============================================================================

def cell_counts(text):
    sections = re.split(r"^=== (\S+) ===$", text, flags=re.M)
    if len(sections) < 3:
        fail("no module section in the statistics report")
    if len(sections) > 3:
        fail("statistics of a hierarchical netlist, expected one flat module")
    body = sections[2]
    if not re.search(r"^\s*\d+\s+\S*\s*cells$", body, flags=re.M):
        fail("no cell list in the statistics report")

    counts = {}
    for match in re.finditer(r"^\s*(\d+)\s+(?:[-+.\dEe]+\s+)?(\S+_ASAP7_\w+|fake\w+)\s*$",
                             body, flags=re.M):
        counts[match.group(2)] = counts.get(match.group(2), 0) + int(match.group(1))
    if not counts:
        fail("empty cell list in the statistics report")
    return counts


# =============================================================================
# Timing
# =============================================================================

def setup_paths(text):
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"^Endpoint: (\S+)", block, flags=re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, flags=re.M)
        corner = re.search(r"^Corner: (\S+)", block, flags=re.M)
        if not (end and slack):
            fail("unreadable path in the timing report")
        if corner and corner.group(1) != "WC":
            continue
        paths.append((float(slack.group(1)), start, end.group(1)))
    if not paths:
        fail("no setup path in the timing report")
    return sorted(paths)


# =============================================================================
# Summary
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--zmax", required=True, type=int)
    args = parser.parse_args()

    counts = cell_counts(read(args.reports / "synth_stat.txt"))
    paths = setup_paths(read(args.reports / "1_synth_timing.rpt"))

    macros = {name: n for name, n in counts.items() if name.startswith(MACRO_PREFIXES)}
    cells = sum(n for name, n in counts.items() if name not in macros)

    print(f"{'standard cells':<28}{cells:>10}")
    print(f"{'cells per lane':<28}{cells / args.zmax:>10.1f}")
    print(f"{'macros':<28}{sum(macros.values()):>10}")
    for name in sorted(macros):
        print(f"  {name:<26}{macros[name]:>10}")
    print(f"{'worst setup slack WC (ps)':<28}{paths[0][0]:>10.1f}")

    failing = [path for path in paths if path[0] < 0]
    if failing:
        print("failing paths (slack ps, startpoint, endpoint)")
        for slack, start, end in failing:
            print(f"  {slack:>9.1f}  {start}  {end}")
    else:
        print("no failing setup path")


if __name__ == "__main__":
    main()
