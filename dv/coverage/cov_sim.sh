#!/bin/sh
# -----------------------------------------------------------------------------
# cov_sim.sh : runs one top-level case with its own coverage file
# -----------------------------------------------------------------------------

# kvr_run.py starts this script in place of the simulator. KVR_COV_SIM names
# the coverage model and KVR_COV_DIR the folder of the coverage files.
: "${KVR_COV_SIM:?}" "${KVR_COV_DIR:?}"

name=case
for arg in "$@"; do
  case "$arg" in
    +case=*)       name=$(basename "${arg#+case=}") ;;
    +seed=*)       seed=${arg#+seed=} ;;
    +src_gap=*)    gap=${arg#+src_gap=} ;;
    +sink_stall=*) stall=${arg#+sink_stall=} ;;
  esac
done

exec "$KVR_COV_SIM" "$@" "+verilator+coverage+file+$KVR_COV_DIR/$name-s$seed-g$gap-k$stall.dat"
