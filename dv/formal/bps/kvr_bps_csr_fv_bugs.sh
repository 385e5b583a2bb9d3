#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# kvr_bps_csr_fv_bugs.sh : deliberate test bugs of the CSR proof
# -----------------------------------------------------------------------------
#
# Usage: kvr_bps_csr_fv_bugs.sh BUILD [NAME ...]
#
# Each row of kvr_bps_csr_fv_bugs.tsv is applied to a copy of the RTL in
# BUILD, and a bounded check of its property alone must fail on the copy.
# A row whose sed script changes nothing, a run that errors and a failure of
# another property all count against the row.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: kvr_bps_csr_fv_bugs.sh BUILD [NAME ...]}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)

depth=12
properties=(a_read_data a_read_resp a_write_resp a_write_request a_read_request
  a_write_first a_request_bound a_irq a_burst_regs a_status a_counters a_events)

# =============================================================================
# Rows
# =============================================================================

caught=0
missed=0

while IFS=$'\t' read -r name property fault script; do
  case "$name" in '#'* | '') continue ;; esac
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi

  bit=-1
  for index in "${!properties[@]}"; do
    if [ "${properties[$index]}" = "$property" ]; then
      bit=$index
    fi
  done
  work=$build/bug-$name
  rm -rf "$work"
  mkdir -p "$work"

  if [ "$bit" -lt 0 ]; then
    echo "$name: fail, unknown property $property"
    missed=$((missed + 1))
    continue
  fi

  sed -e "$script" "$root/rtl/kvr_bps_csr.sv" > "$work/kvr_bps_csr.sv"
  if cmp -s "$root/rtl/kvr_bps_csr.sv" "$work/kvr_bps_csr.sv"; then
    echo "$name: fail, the sed script does not apply"
    missed=$((missed + 1))
    continue
  fi

  # Bounded check of the one property, without the helper invariants
  mask=$(printf "12'h%03X" $((1 << bit)))
  cat > "$work/bug.sby" <<SBY
[options]
mode bmc
depth $depth

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \\
  kvr_bps_pkg.sv kvr_bps_csr.sv kvr_bps_csr_fv_core.sv --top kvr_bps_csr_fv_core
read_verilog -formal -DKVR_BPS_CSR_FV_CHECKS=$mask kvr_bps_csr_fv_top.v
prep -top kvr_bps_csr_fv_top

[files]
$root/rtl/kvr_bps_pkg.sv
$work/kvr_bps_csr.sv
$here/kvr_bps_csr_fv_core.sv
$here/kvr_bps_csr_fv_top.v
SBY

  start=$(date +%s)
  sby -f -d "$work/run" "$work/bug.sby" > "$work/run.log" 2>&1
  seconds=$(($(date +%s) - start))
  failed=$(grep -o 'failed assertion kvr_bps_csr_fv_top\.[a-z_]*' "$work/run.log" \
    | sed 's/.*\.//' | sort -u | tr '\n' ' ')
  step=$(grep -o 'failed assertion .* step [0-9]*' "$work/run.log" | head -1 | sed 's/.* //')

  if grep -q 'DONE (FAIL' "$work/run.log" && [ "$failed" = "$property " ]; then
    echo "$name: caught by $property at step $step in ${seconds} s"
    caught=$((caught + 1))
  else
    echo "$name: fail, expected $property to fail, got '${failed:-no failure}', see $work/run.log"
    missed=$((missed + 1))
  fi
done < "$here/kvr_bps_csr_fv_bugs.tsv"

echo "$caught caught, $missed missed"
test "$missed" -eq 0 && test "$caught" -gt 0
