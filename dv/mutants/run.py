#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run.py : apply each mutant to a copy and run its test
# -----------------------------------------------------------------------------
"""Runs the rows of mutants.tsv, each on its own copy of the tree.

A row is killed when its test fails. A mutant that does not build, or a test
that runs past the wall-clock limit, is not a kill. Rows listed in
waivers.tsv with a reason are reported but do not fail the run.

Every test named in the table first runs once on an unchanged copy, and must
pass there, because a test that already fails would kill every row.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import time

# Verilator or C++ build failures, as opposed to a failing check
BUILD_ERROR = re.compile(r"%Error: Exiting due to|%Error-[A-Z]+|\.(cpp|h):\d+:\d+: error:|Cannot find file")

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
# Per block: mutant table, waivers and the top that a mutant must still build
BLOCKS = {
    "ldpc": (HERE / "mutants.tsv", HERE / "waivers.tsv", "kvr_top"),
    "bps": (HERE / "bps_mutants.tsv", HERE / "bps_waivers.tsv", "kvr_bps_top"),
    "frm": (HERE / "frm_mutants.tsv", HERE / "frm_waivers.tsv", "kvr_frm_top"),
}
COPY = ["rtl", "dv", "sw", "syn", "Makefile"]


def load(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply_mutation(rtl, row):
    """Replaces the row's line in the copy under rtl; False when it is gone."""
    path = rtl / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def use_cache(build):
    """Shares compiled objects between the copies through ccache, if present."""
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(build / "ccache"))


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    src = work / "src"
    src.mkdir(parents=True)
    for name in COPY:
        item = ROOT / name
        if item.is_dir():
            shutil.copytree(item, src / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(item, src / name)
    return src


def run_test(test, src, work, limit, make_jobs, mutant=False):
    """Runs one test of the table on a copy; None means it timed out."""
    kind, name = test.split("/", 1)
    if kind == "unit":
        # A mutant that changes a width only warns, and its test must judge it,
        # so the unit's -Wall warnings do not stop a mutant's build
        command = ["make", "-C", str(src / "dv" / "unit" / name), "test", f"BUILD={work / 'build'}",
                   f"JOBS={make_jobs}"] + (["EXTRA_FLAGS=-Wno-fatal"] if mutant else [])
    elif kind == "bps":
        # The control makes the cases once and every mutant copy reuses them.
        # A mutant stops at its first failed run, the control runs them all.
        command = ["make", "-C", str(src / "dv" / "bps"), name, f"BUILD={work / 'build'}",
                   f"JOBS={make_jobs}", f"BUILD_JOBS={make_jobs}",
                   f"CASES={work.parent / f'cases-{name}'}"] + (["FAIL_FAST=1"] if mutant else [])
    elif kind == "frm":
        command = ["make", "-C", str(src / "dv" / "frm"), name, f"BUILD={work / 'build'}",
                   f"JOBS={make_jobs}", f"BUILD_JOBS={make_jobs}"]
    else:
        command = ["make", "-C", str(src / "dv" / "tb"), "test", f"CASE={name}",
                   f"BUILD={work / 'build'}", f"JOBS={make_jobs}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return None, ""
    return result.returncode, result.stdout + result.stderr


def run_control(test, build, limit, make_jobs):
    work = build / ("control-" + test.replace("/", "-"))
    start = time.monotonic()
    try:
        code, log = run_test(test, copy_tree(work), work, limit, make_jobs)
    finally:
        shutil.rmtree(work, ignore_errors=True)
    verdict = "passed" if code == 0 else "timed out" if code is None else "failed"
    return test, verdict, log[-5000:], time.monotonic() - start


def run_row(row, build, limit, make_jobs, top):
    start = time.monotonic()
    try:
        return (*run_copy(row, build, limit, make_jobs, top), time.monotonic() - start)
    finally:
        # Each copy holds its own simulator builds, so free the disk as rows end
        shutil.rmtree(build / f"m{int(row['id']):02d}", ignore_errors=True)


def run_copy(row, build, limit, make_jobs, top):
    work = build / f"m{int(row['id']):02d}"
    src = copy_tree(work)

    if not apply_mutation(src / "rtl", row):
        return row, "line gone", ""

    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-F",
                           str(src / "rtl" / f"{top}.f"), "--top-module", top],
                          capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build", lint.stderr[-2000:]

    code, log = run_test(row["test"], src, work, limit, make_jobs, mutant=True)
    if code is None:
        return row, "timed out", ""
    if code == 0:
        return row, "survived", log[-5000:]
    if BUILD_ERROR.search(log):
        return row, "does not build", log[-5000:]
    return row, "killed", log[-5000:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--rows", default="", help="comma-separated row ids to run")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per row")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ldpc")
    args = parser.parse_args()

    table, waivers, top = BLOCKS[args.block]
    rows = load(table)
    if not rows:
        raise SystemExit(f"{table.name} is missing or empty")
    units = [u for u in args.units.split(",") if u]
    if units:
        rows = [r for r in rows if r["unit"] in units]
    ids = [i for i in args.rows.split(",") if i]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    waived = {w["id"]: w["reason"] for w in load(waivers)}
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Rows share the cores, so each test builds with its own part of them
    make_jobs = max(1, (os.cpu_count() or 1) // args.jobs)
    use_cache(build)

    # Controls on the unchanged tree, which also fill the object cache and
    # make the shared cases afresh
    for cases in build.glob("cases-*"):
        shutil.rmtree(cases)
    failed = 0
    broken = set()
    tests = sorted({r["test"] for r in rows})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, verdict, log, seconds in pool.map(
                lambda t: run_control(t, build, args.limit, make_jobs), tests):
            print(f"control {test:<25} {seconds:5.0f} s  {verdict}")
            if verdict != "passed":
                broken.add(test)
                (build / ("control-" + test.replace("/", "-") + ".log")).write_text(log)
    for row in rows:
        if row["test"] in broken:
            failed += 1
            print(f"{row['id']:>3} {row['unit']:<7} {row['file']}:{row['line']:<5}     0 s  "
                  f"not run, control of {row['test']} failed")
    total = len(rows)
    rows = [r for r in rows if r["test"] not in broken]

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, log, seconds in pool.map(lambda r: run_row(r, build, args.limit, make_jobs, top),
                                                   rows):
            note = ""
            if verdict != "killed":
                if row["id"] in waived:
                    note = f" (waived: {waived[row['id']]})"
                else:
                    failed += 1
                    (build / f"m{int(row['id']):02d}.log").write_text(log)
            print(f"{row['id']:>3} {row['unit']:<7} {row['file']}:{row['line']:<5} {seconds:5.0f} s  "
                  f"{verdict}{note}")
    print(f"{total - failed} passed, {failed} failed")
    raise SystemExit(1 if failed else 0)


if __name__ == "__main__":
    main()
