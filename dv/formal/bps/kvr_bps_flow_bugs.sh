#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# kvr_bps_flow_bugs.sh : planted bug runs of the symbol flow proofs
# -----------------------------------------------------------------------------

# Usage: kvr_bps_flow_bugs.sh BUILD [RTL]
# Each row of kvr_bps_flow_bugs.tsv is applied to its own copy of the RTL. A
# bug that does not apply, or whose task passes or errors, counts as a failure.
# A task named proof:task runs from proof.sby, any other from
# kvr_bps_flow_fv.sby.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=$1
rtl=$(cd "${2:-$here/../../../rtl}" && pwd)
caught=0
missed=0

while IFS=$'\t' read -r name file expr task; do
  case "$name" in ''|'#'*) continue ;; esac
  proof=kvr_bps_flow_fv
  case "$task" in *:*) proof=${task%%:*}; task=${task#*:} ;; esac
  work=$build/bugs/$name
  rm -rf "$work"
  mkdir -p "$work/rtl"
  cp "$rtl"/*.sv "$rtl"/*.svh "$work/rtl/"
  cp "$here"/kvr_bps_flow_*.sv "$here"/kvr_bps_flow_*.v "$work/"

  # Apply the bug and make sure it changed the copy
  sed -i "$expr" "$work/rtl/$file"
  if cmp -s "$rtl/$file" "$work/rtl/$file"; then
    echo "$name: not applied to $file"
    missed=$((missed + 1))
    continue
  fi

  sed "s|^\.\./\.\./\.\./rtl/|rtl/|" "$here/$proof.sby" > "$work/$proof.sby"
  (cd "$work" && sby -f -d run "$proof.sby" "$task" > run.log 2>&1)
  if grep -q 'DONE (FAIL' "$work/run.log"; then
    echo "$name: $task fails as expected"
    caught=$((caught + 1))
  else
    echo "$name: $task did not fail, see $work/run.log"
    missed=$((missed + 1))
  fi
done < "$here/kvr_bps_flow_bugs.tsv"

echo "$caught bugs caught, $missed missed"
test "$missed" -eq 0 && test "$caught" -gt 0
