#!/usr/bin/env bash
# run every proof and cover job: run.sh [BUILD_DIR] [NAME_FILTER]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
filter=${2:-}
jobs=${FORMAL_JOBS:-$(nproc)}

# sby file and task of each job; a file without tasks has an empty task
list=(
  "codec_wpat w00"
  "codec_wpat w01"
  "codec_wpat w02"
  "codec_wpat w03"
  "codec_wpat w04"
  "codec_wpat w05"
  "codec_wpat w06"
  "codec_wpat w07"
  "codec_wpat w08"
  "codec_wpat w09"
  "codec_wpat w10"
  "codec_wpat w11"
  "codec_wpat w12"
  "codec_wpat w13"
  "codec_wpat w14"
  "codec_wpat w15"
  "codec_wpat cover"
  "codec_bdelta b64d1"
  "codec_bdelta b64d2"
  "codec_bdelta b64d4"
  "codec_bdelta b32d1"
  "codec_bdelta b32d2"
  "codec_bdelta b64d1_cover"
  "codec_bdelta b64d2_cover"
  "codec_bdelta b64d4_cover"
  "codec_bdelta b32d1_cover"
  "codec_bdelta b32d2_cover"
  "alloc_own bmc"
  "alloc_own bmc_timing"
  "alloc_own cover"
  "realloc_lock prove"
  "realloc_lock cover"
  "mem_order prove"
  "mem_order bmc"
  "mem_order bmc_write"
  "mem_order cover"
)

run_one() {
  local file=$1
  local task=$2
  local name=${file}_${task}
  local start=$SECONDS
  rm -rf "$build/$name"
  (cd "$here" && sby -f "$file.sby" -d "$build/$name" $task >"$build/$name.log" 2>&1)
  local status
  status=$(tail -n 1 "$build/$name/status" 2>/dev/null | awk '{print $1}')
  [ -n "$status" ] || status=ERROR
  printf '%-28s %-8s %5ds\n' "$name" "$status" $((SECONDS - start)) >"$build/$name.result"
}

# the longest jobs start first, so the run does not end waiting on one of them
first=(
  "alloc_own bmc"
  "mem_order bmc"
  "codec_wpat w13"
  "codec_wpat w15"
  "codec_wpat w14"
  "codec_wpat w11"
  "mem_order bmc_write"
  "realloc_lock prove"
  "mem_order prove"
)
declare -A early
for entry in "${first[@]}"; do
  early[$entry]=1
done
order=("${first[@]}")
for entry in "${list[@]}"; do
  [ -n "${early[$entry]:-}" ] || order+=("$entry")
done

running=0
for entry in "${order[@]}"; do
  set -- $entry
  [ -n "$filter" ] && [[ "$1_$2" != *$filter* ]] && continue
  run_one "$1" "$2" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
for entry in "${list[@]}"; do
  set -- $entry
  [ -n "$filter" ] && [[ "$1_$2" != *$filter* ]] && continue
  line=$(cat "$build/$1_$2.result")
  echo "$line"
  if [ "$(echo "$line" | awk '{print $2}')" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
# a filter that selects no job proves nothing, so it fails
if [ $((passed + failed)) -eq 0 ]; then
  echo "no job matches '$filter'"
  exit 1
fi
[ "$failed" -eq 0 ]
