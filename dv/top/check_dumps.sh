#!/usr/bin/env bash
# Memory dump check of the top-level tests
#
# Runs the placement checker on every dump that the testbench wrote into the
# folder given (plusarg +DUMP_DIR). Exits 1 if any dump fails or none is found.

set -u

dir=${1:?usage: check_dumps.sh DUMP_DIR}
here=$(cd "$(dirname "$0")" && pwd)
pass=0
fail=0

for setup in "$dir"/*.setup; do
  [[ -e $setup ]] || continue
  name=${setup%.setup}
  echo "check $(basename "$name")"
  if python3 "$here/../scripts/check_memory.py" "$name.mem" "$setup" "$name.model" \
    >"$name.check.log" 2>&1; then
    pass=$((pass + 1))
    tail -n 1 "$name.check.log" | sed 's/^/     /'
  else
    fail=$((fail + 1))
    echo "FAIL $(basename "$name"), log $name.check.log"
    tail -n 12 "$name.check.log" | sed 's/^/     /'
  fi
done

echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
