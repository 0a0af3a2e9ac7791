#!/usr/bin/env bash
# Regression of CI: lint, elaboration, tests, coverage, proofs and mutants
set -euo pipefail
cd "$(dirname "$0")/.."

build=${BUILD:-build}
logs=$build/ci
mkdir -p "$logs"
start=$SECONDS

# Start one make target in the background, into a log of its own
started=()
start_target() {
  local target=$1
  echo "ci: make $target started, log $logs/$target.log"
  rm -f "$logs/$target.state"
  (
    began=$SECONDS
    if make -s "$target" BUILD="$build" >"$logs/$target.log" 2>&1; then
      echo "ok $((SECONDS - began))" >"$logs/$target.state"
    else
      echo "failed $((SECONDS - began))" >"$logs/$target.state"
    fi
    echo "ci: make $target finished after $((SECONDS - start)) s, $(cat "$logs/$target.state")"
  ) &
  started+=("$target")
}

# Run one make target in the foreground
status=0
run_target() {
  local target=$1 began=$SECONDS
  echo "ci: make $target"
  if make -s "$target" BUILD="$build"; then
    echo "ci: make $target passed in $((SECONDS - began)) s"
  else
    echo "ci: make $target failed after $((SECONDS - began)) s"
    status=1
  fi
}

# The proofs of CI run beside everything else from the start, three at a
# time and the longest first, at the normal priority that the tests leave to
# them. Lint and elaboration are short and single-threaded, so they run
# beside the tests. Coverage takes the Verilator data of the tests, so it
# follows them, and the mutants run beside it, so that each fills the cores
# that the other's longest runs leave idle.
start_target formal-ci
start_target lint
start_target elab
run_target test
start_target mutants
run_target coverage

# Report the background targets
wait
for target in "${started[@]}"; do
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
