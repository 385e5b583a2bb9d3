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
#
# A counter cannot reach 2^32 in a bounded run from reset, so a_counter_wrap
# is checked from a free start, which drops the first reset. The rule spans
# two cycles, so that check is kept short. Before the first such row, the same
# check runs on the product RTL and must pass.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: kvr_bps_csr_fv_bugs.sh BUILD [NAME ...]}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)

depth=12
free_depth=4
properties=(a_read_data a_read_resp a_write_resp a_write_request a_read_request
  a_write_first a_request_bound a_irq a_burst_regs a_status a_counters a_events
  a_reset_outputs a_reset_values a_reset_release a_counter_wrap)
free_start=" a_counter_wrap "

# =============================================================================
# Bounded check
# =============================================================================

# run_check DIR RTL MASK [DEFINE]: writes DIR/bug.sby and runs it
run_check() {
  local steps=$depth
  if [ -n "${4:-}" ]; then
    steps=$free_depth
  fi
  cat > "$1/bug.sby" <<SBY
[options]
mode bmc
depth $steps

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \\
  kvr_bps_pkg.sv kvr_bps_csr.sv kvr_bps_csr_fv_core.sv --top kvr_bps_csr_fv_core
read_verilog -formal -DKVR_BPS_CSR_FV_CHECKS=$3 ${4:-} kvr_bps_csr_fv_top.v
prep -top kvr_bps_csr_fv_top

[files]
$root/rtl/kvr_bps_pkg.sv
$2
$here/kvr_bps_csr_fv_core.sv
$here/kvr_bps_csr_fv_top.v
SBY
  sby -f -d "$1/run" "$1/bug.sby" > "$1/run.log" 2>&1
}

# The free start on the product RTL, run once
free_checked=0
free_ok=0

check_free_start() {
  local work=$build/free-start product=$root/rtl/kvr_bps_csr.sv
  local mask=0 index start seconds
  for index in "${!properties[@]}"; do
    if [[ "$free_start" == *" ${properties[$index]} "* ]]; then
      mask=$((mask | (1 << index)))
    fi
  done
  rm -rf "$work"
  mkdir -p "$work"
  start=$(date +%s)
  run_check "$work" "$product" "$(printf "16'h%04X" $mask)" -DKVR_BPS_CSR_FV_FREE_START
  seconds=$(($(date +%s) - start))
  free_checked=1
  if grep -q 'DONE (PASS' "$work/run.log"; then
    echo "free start:${free_start}holds on the product RTL in ${seconds} s"
    free_ok=1
  else
    echo "free start: fail,${free_start}does not hold on the product RTL, see $work/run.log"
  fi
}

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
  define=
  if [[ "$free_start" == *" $property "* ]]; then
    if [ "$free_checked" -eq 0 ]; then
      check_free_start
    fi
    if [ "$free_ok" -eq 0 ]; then
      echo "$name: fail, the free start of $property does not hold on the product RTL"
      missed=$((missed + 1))
      continue
    fi
    define=-DKVR_BPS_CSR_FV_FREE_START
  fi
  mask=$(printf "16'h%04X" $((1 << bit)))

  start=$(date +%s)
  run_check "$work" "$work/kvr_bps_csr.sv" "$mask" "$define"
  seconds=$(($(date +%s) - start))
  failed=$(grep -o 'failed assertion kvr_bps_csr_fv_top\.[a-z_]*' "$work/run.log" \
    | sed 's/.*\.//' | sort -u | tr '\n' ' ')
  step=$(grep -o 'failed assertion .* step [0-9]*' "$work/run.log" | head -1 | sed 's/.* //')

  if grep -q 'DONE (FAIL' "$work/run.log" && [ "$failed" = "$property " ]; then
    echo "$name: caught by $property at step $step in ${seconds} s${define:+ from a free start}"
    caught=$((caught + 1))
  else
    echo "$name: fail, expected $property to fail, got '${failed:-no failure}', see $work/run.log"
    missed=$((missed + 1))
  fi
done < "$here/kvr_bps_csr_fv_bugs.tsv"

echo "$caught caught, $missed missed"
test "$missed" -eq 0 && test "$caught" -gt 0
