#!/usr/bin/env bash
# Regression of CI: lint and elaboration beside the tests, then the mutants
set -euo pipefail
cd "$(dirname "$0")/.."

build=${BUILD:-build}
logs=$build/ci
mkdir -p "$logs"
start=$SECONDS

# Run lint and elaboration beside the tests, each into a log of its own.
# They are short and single-threaded, and the tests keep the other cores busy.
for target in lint elab; do
  echo "ci: make $target started, log $logs/$target.log"
  (
    began=$SECONDS
    if make -s "$target" BUILD="$build" >"$logs/$target.log" 2>&1; then
      echo "ok $((SECONDS - began))" >"$logs/$target.state"
    else
      echo "failed $((SECONDS - began))" >"$logs/$target.state"
    fi
    echo "ci: make $target finished, $(cat "$logs/$target.state")"
  ) &
done

# Run the tests and then the mutants in the foreground
status=0
echo "ci: make test"
make -s test BUILD="$build" || status=1
echo "ci: make test ended after $((SECONDS - start)) s"
echo "ci: make mutants-sim"
make -s mutants-sim BUILD="$build" || status=1
echo "ci: make mutants-sim ended after $((SECONDS - start)) s"

# Report lint and elaboration
wait
for target in lint elab; do
  read -r state took <"$logs/$target.state" || state=missing
  if [[ $state != ok ]]; then
    echo "ci: make $target $state, last lines of $logs/$target.log:"
    tail -n 30 "$logs/$target.log"
    status=1
  else
    echo "ci: make $target passed in $took s"
  fi
done

echo "ci: $((SECONDS - start)) s on $(nproc) cores"
exit $status
