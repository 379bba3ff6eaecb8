#!/usr/bin/env bash
# gate-level run: sim.sh with the cells' specify blocks left out, as the netlist runs without delays
top=$1
seed=$2
log=$3
shift 3

# one run at a time, so it takes two cores unless SIM_CORES says otherwise
export SIM_CORES=${SIM_CORES:-2}
exec "$(dirname "$0")/sim.sh" "$top" "$seed" "$log" -nospecify "$@"
