#!/usr/bin/env bash
# eq.sh UNIT NETLIST WORK [STAGES]
# proves NETLIST equal to the RTL of UNIT with eqcheck; exit 0 only on a proof
# libraries come from EQ_CELL_LIBS and EQ_MACRO_LIBS, the budget from EQ_WALL_S and EQ_THREADS
set -euo pipefail
unit=$1
netlist=$2
work=$3
stages=${4:-}
root=$(pwd -P)

# eqcheck refuses a path through a symbolic link and inputs in its working folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
if [ -n "$stages" ] && [ -d "$stages" ]; then
  cp -r "$stages" "$work/in/stages"
fi

# reference from the sources of the list; the macros come from their Liberty as boxes
sources=()
while read -r line; do
  line=${line%%#*}
  line=$(echo "$line" | xargs)
  case "$line" in
    ""|rtl/macros/*) continue ;;
  esac
  sources+=("$root/$line")
done < "$root/rtl/imc.f"

lib_args=()
lib_list=""
for lib in ${EQ_CELL_LIBS} ${EQ_MACRO_LIBS}; do
  lib_args+=(--lib "$lib")
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

gatesyn ref --top "$unit" "${lib_args[@]}" --threads "${EQ_THREADS:-2}" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" "${sources[@]}" > "$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; exit 4; }

# the reference holds x only from its constants; under golden_x free the netlist must
# agree whatever value such an x takes, so the job keeps that default
if grep -qE '^(undriven|z|full_case|parallel_case|latch|stop) ' "$work/in/findings.txt"; then
  echo "reference findings that this job does not handle:"
  grep -E '^(undriven|z|full_case|parallel_case|latch|stop) ' "$work/in/findings.txt"
  exit 4
fi

hints=""
[ -d "$work/in/stages" ] && hints="hints: ['in/stages']"

cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
$hints
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: ${EQ_WALL_S:-3600}
threads: ${EQ_THREADS:-2}
EOF

cd "$work"
start=$(date +%s)
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -E 'Verdict:' run.log || tail -20 run.log
echo "eq $unit: exit $status in $(( $(date +%s) - start )) s"
exit $status
