#!/usr/bin/env bash
# the synthesis and simulation tools must be present; a check that cannot run fails
set -u
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
