#!/usr/bin/env bash
# run one simulation: sim.sh TOP SEED LOG FILELIST... [-- PLUSARG...]
# one core a run by default, because run_tests.py runs one simulation a core (SIM_CORES overrides)
set -uo pipefail
top=$1
seed=$2
log=$3
shift 3
args=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  case "$1" in
    *.f) args+=(-f "$1") ;;
    *) args+=("$1") ;;
  esac
  shift
done
[ $# -gt 0 ] && shift
poppy sim -j "${SIM_CORES:-1}" "${args[@]}" -Isw --top "$top" --seed "$seed" "$@" >"$log" 2>&1
