#!/usr/bin/env bash
# check the protocol models; each must finish with no error within five minutes
set -euo pipefail
out=${1:-build/model}
mkdir -p "$out"
command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }
status=0
for spec in "imc_order stuck" "imc_bank off"; do
  set -- $spec
  name=$1
  rumur --deadlock-detection "$2" "model/$name.m" -o "$out/$name.c"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    tail -n 5 "$out/$name.log"
  else
    echo "model $name failed or ran past five minutes, see $out/$name.log"
    status=1
  fi
done
exit $status
