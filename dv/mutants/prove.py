#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# prove.py : equivalence proofs of surviving mutants with eqy
# -----------------------------------------------------------------------------
"""Proves the rows of waivers.tsv whose kind is "equivalent".

Each row names an eqy script in eqy/. The original RTL goes to gold/ and the
mutated copy to gate/ of a work folder, and eqy must end in DONE (PASS).
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess

from run import HERE, ROOT, TABLE, WAIVERS, apply_mutation, load


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "equivalence"))
    args = parser.parse_args()

    rows = {r["id"]: r for r in load(TABLE)}
    proofs = [w for w in load(WAIVERS) if w["kind"] == "equivalent"]
    if not proofs:
        raise SystemExit("waivers.tsv lists no equivalence proof")

    def prove(proof):
        row = rows[proof["id"]]
        work = pathlib.Path(args.build) / f"m{int(row['id']):02d}"
        shutil.rmtree(work, ignore_errors=True)
        for side in ("gold", "gate"):
            shutil.copytree(ROOT / "rtl", work / side / "rtl")
        shutil.copy2(HERE / "eqy" / proof["proof"], work)
        for wrapper in (HERE / "eqy").glob("*.sv"):
            shutil.copy2(wrapper, work)

        # Macros and cells as black boxes for units that hold RAMs
        library = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
        (work / "liberty").mkdir()
        for pattern in ("fakeram*.lib", "fakeregfile*.lib", "asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib"):
            for lib in library.glob(pattern):
                (work / "liberty" / lib.name).symlink_to(lib)

        if not apply_mutation(work / "gate" / "rtl", row):
            return row, "line gone"

        result = subprocess.run(["eqy", "-f", proof["proof"]], cwd=work,
                                capture_output=True, text=True)
        passed = result.returncode == 0 and "DONE (PASS" in result.stdout
        return row, "proved" if passed else "not proved"

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(len(proofs)) as pool:
        for row, verdict in pool.map(prove, proofs):
            failed += verdict != "proved"
            print(f"{row['id']:>3} {row['file']}:{row['line']} {verdict}")
    print(f"{len(proofs) - failed} passed, {failed} failed")
    raise SystemExit(1 if failed else 0)


if __name__ == "__main__":
    main()
