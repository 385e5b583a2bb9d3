#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# prove.py : equivalence proofs of surviving mutants
# -----------------------------------------------------------------------------
"""Proves the waiver rows of one block whose kind is "equivalent".

Each row names a proof in eqy/, an eqy script or a Yosys script. The original
RTL goes to gold/ and the mutated copy to gate/ of a work folder. eqy must end
in DONE (PASS), and a Yosys script must exit cleanly after equiv_status
reports every $equiv cell proven. The block (--block, ldpc by default) selects
the mutant table and waivers as run.py does.

With --control, the proof is instead run on a killed mutant and must reach
its end and report a difference, which shows that the setup can fail.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import time

from run import BLOCKS, HERE, ROOT, apply_mutation, load

# Last line of equiv_status when some $equiv cell stays unproven
UNPROVEN = re.compile(r"Of those cells \d+ are proven and [1-9]\d* are unproven")


def run_proof(row, proof, build):
    """Returns "proved", "disproved" or "not proved" (setup error or undecided)."""
    work = build / f"m{int(row['id']):02d}"
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    shutil.copy2(HERE / "eqy" / proof, work)
    for wrapper in (HERE / "eqy").glob("*.sv"):
        shutil.copy2(wrapper, work)

    # Macros and cells as black boxes for units that hold RAMs
    library = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    (work / "liberty").mkdir()
    for pattern in ("fakeram*.lib", "fakeregfile*.lib", "asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib"):
        for lib in library.glob(pattern):
            (work / "liberty" / lib.name).symlink_to(lib)

    if not apply_mutation(work / "gate" / "rtl", row):
        return "line gone"

    if proof.endswith(".ys"):
        result = subprocess.run(["yosys", "-q", "-l", "yosys.log", "-s", proof],
                                cwd=work, capture_output=True, text=True)
        log = (work / "yosys.log").read_text() if (work / "yosys.log").exists() else ""
        if result.returncode == 0 and "Equivalence successfully proven!" in log:
            return "proved"
        return "disproved" if UNPROVEN.search(log) else "not proved"

    result = subprocess.run(["eqy", "-f", proof], cwd=work, capture_output=True, text=True)
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "proved"
    return "disproved" if "DONE (FAIL" in result.stdout else "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "equivalence"))
    parser.add_argument("--control", nargs=2, action="append", metavar=("ID", "PROOF"),
                        help="run PROOF on the killed mutant ID, which must be disproved")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ldpc")
    args = parser.parse_args()

    table, waivers, _ = BLOCKS[args.block]
    rows = {r["id"]: r for r in load(table)}
    if args.control:
        jobs = [(rows[row_id], proof, "disproved") for row_id, proof in args.control]
    else:
        jobs = [(rows[w["id"]], w["proof"], "proved") for w in load(waivers) if w["kind"] == "equivalent"]
        if not jobs:
            raise SystemExit(f"{waivers.name} lists no equivalence proof")

    build = pathlib.Path(args.build) / ("control" if args.control else "proof")

    def job(item):
        row, proof, expected = item
        start = time.monotonic()
        verdict = run_proof(row, proof, build)
        return row, proof, expected, verdict, time.monotonic() - start

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(len(jobs)) as pool:
        for row, proof, expected, verdict, seconds in pool.map(job, jobs):
            failed += verdict != expected
            print(f"{row['id']:>3} {row['file']}:{row['line']} {proof} {verdict} ({seconds:.0f} s)")
    print(f"{len(jobs) - failed} passed, {failed} failed")
    raise SystemExit(1 if failed else 0)


if __name__ == "__main__":
    main()
