#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# draw.py : draw mutant lines and write the mutant table
# -----------------------------------------------------------------------------
"""Draws RTL lines with shuf and picks one fault per line.

Run once per block; later draws only append rows (--add, with --control and
--datapath counts, and --changed to draw on the lines that a change touched).
New ids continue from the largest id in the table. The table of each block
sits beside this script (mutants.tsv for the decoder, bps_mutants.tsv for
Kinvara-BPS, frm_mutants.tsv for Kinvara-FRM): id, unit, file, line, old text, new text, test.
"""

import argparse
import pathlib
import re
import subprocess

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
# Per block: table, control and datapath unit prefixes, and the test of a
# unit's rows (None for the unit's own testbench)
BLOCKS = {
    "ldpc": (HERE / "mutants.tsv",
             ("kvr_sched", "kvr_csr", "kvr_ingest", "kvr_egress", "kvr_wram"),
             ("kvr_cnu", "kvr_rot"),
             None),
    "bps": (HERE / "bps_mutants.tsv",
            ("kvr_bps_csr", "kvr_bps_ingest", "kvr_bps_egress", "kvr_bps_track"),
            ("kvr_bps_metric", "kvr_bps_window", "kvr_bps_derot"),
            "bps/test"),
    "frm": (HERE / "frm_mutants.tsv",
            ("kvr_frm_csr", "kvr_frm_switch", "kvr_frm_egress"),
            ("kvr_frm_lane", "kvr_frm_deskew", "kvr_frm_deframe", "kvr_frm_tx"),
            "frm/quick"),
}

# Fixed operator list, tried in order starting at a per-row offset
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (" < ", " <= "),
    (">=", ">"),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " ~^ "),
    ("~", ""),
    ("!", ""),
]

# Single-character operators must not match inside two-character ones
GUARDS = {"~": re.compile(r"~(?![\^&|])"), "!": re.compile(r"!(?!=)")}

SKIP = re.compile(r"^\s*(//|`|input|output|import|parameter|localparam|typedef|module|endmodule|"
                  r"logic|assert|cover|assume|else\s+\$|\$|a_|c_)")


def unit_of(name, prefixes):
    for prefix in prefixes:
        if name.startswith(prefix):
            return prefix[4:]
    return None


def candidates(prefixes):
    rows = []
    for path in sorted((ROOT / "rtl").glob("kvr_*.sv")):
        if not path.name.startswith(prefixes):
            continue
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if text.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            elif text.startswith("`endif"):
                in_checks = False
            code = text.split("//")[0]
            if in_checks or SKIP.match(code) or not code.strip():
                continue
            # Nonblocking assignments are not relational operators
            probe = code.replace("<=", "\0") if re.search(r"^\s*\w[\w\[\]\.:]*\s*<=", code) else code
            if any(old in probe for old, _ in OPERATORS):
                rows.append((path.name, number, text))
    return rows


def changed_lines(revision):
    """Lines of rtl/ that differ from a revision, as (file name, line) pairs."""
    out = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout
    lines, name = set(), None
    for text in out.splitlines():
        if text.startswith("+++ "):
            name = pathlib.Path(text[4:]).name
        elif hunk := re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text):
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            lines.update((name, number) for number in range(first, first + count))
    return lines


def mutate(text, start):
    code = text.split("//")[0]
    nba = re.match(r"^(\s*\w[\w\[\]\.: +\-]*\s*<=)(.*)$", code)
    head, body = (nba.group(1), nba.group(2)) if nba else ("", code)
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        guard = GUARDS.get(old)
        if guard is not None:
            if guard.search(body):
                return head + guard.sub(new, body, count=1) + text[len(code):]
        elif old in body:
            return head + body.replace(old, new, 1) + text[len(code):]
    return None


def shuf(lines, count, seed):
    source = HERE / ".shuf_source"
    source.write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(lines), capture_output=True, text=True, check=True)
    source.unlink()
    return out.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ldpc")
    parser.add_argument("--changed", metavar="REVISION",
                        help="draw only on lines changed since REVISION")
    args = parser.parse_args()

    table, control, datapath, block_test = BLOCKS[args.block]
    if table.exists() and not args.add:
        raise SystemExit(f"{table.name} exists; rows are only added (--add)")

    existing = table.read_text().splitlines() if table.exists() else []
    rows = [line.split("\t") for line in existing[1:] if line.strip()]
    out = existing or ["id\tunit\tfile\tline\told\tnew\ttest"]

    # Rows leave the table, so ids continue from the largest one
    next_id = max((int(row[0]) for row in rows), default=0) + 1
    taken = {(row[2], int(row[3])) for row in rows}

    changed = changed_lines(args.changed) if args.changed else None
    for prefixes, count in ((control, args.control), (datapath, args.datapath)):
        pool = [entry for entry in candidates(prefixes) if entry[:2] not in taken]
        if changed is not None:
            pool = [entry for entry in pool if entry[:2] in changed]
        keys = [f"{name}:{number}" for name, number, _ in pool]
        picked = shuf(keys, count, args.seed + next_id)
        lookup = {f"{name}:{number}": (name, number, text) for name, number, text in pool}
        for key in picked:
            name, number, text = lookup[key]
            new = mutate(text, next_id)
            if new is None or new == text:
                continue
            unit = unit_of(name, control + datapath)
            out.append("\t".join([str(next_id), unit, name, str(number), text.strip(),
                                  new.strip(), block_test or f"unit/{unit}"]))
            next_id += 1

    table.write_text("\n".join(out) + "\n")
    print(f"{len(out) - 1} rows in {table.name}")


if __name__ == "__main__":
    main()
