#!/usr/bin/env bash
# Proof runner

set -u

list=${1:-formal/proofs.list}
out=${BUILD:-build}/formal
limit=${FORMAL_TIMEOUT:-1800}
only=${PROOFS:-}
mkdir -p "$out"

for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: missing tool $tool"
    exit 1
  fi
done

passed=0
failed=0
summary=()

# Run each listed task in a folder of its own
while read -r unit task; do
  [[ -z $unit || $unit == \#* ]] && continue
  name=${unit}_$task
  [[ -n $only && " $only " != *" $name "* ]] && continue
  sby_file=formal/$unit/sch_$unit.sby
  work=$out/$name
  log=$out/$name.log
  echo "formal: $name started (limit ${limit} s)"
  start=$SECONDS
  if [[ ! -f $sby_file ]]; then
    echo "no proof script $sby_file" >"$log"
    rc=1
  else
    timeout "$limit" sby -f -d "$work" "$sby_file" "$task" >"$log" 2>&1
    rc=$?
  fi
  took=$((SECONDS - start))

  # Read the method and depth from the task's own configuration
  mode=$(awk '$1 == "mode" {print $2}' "$work/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$work/config.sby" 2>/dev/null)
  engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print; exit}' \
    "$work/config.sby" 2>/dev/null)
  status=$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)' "$log" | tail -n 1 | cut -c 7-)
  [[ $rc -eq 124 ]] && status=TIMEOUT
  [[ -z $status ]] && status=ERROR

  # A bounded pass names its depth. Anything but a pass fails the run.
  case $mode in
    bmc) method="bounded to depth ${depth:-20}" ;;
    prove) method="unbounded${depth:+, induction depth $depth}" ;;
    *) method="mode ${mode:-unknown}" ;;
  esac
  line="$name: $status, $method ($engine), $took s"
  if [[ $status == PASS && $rc -eq 0 ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -E 'failed assertion|summary: .*(returned|trace)' "$log" | sed 's/^/    /' | head -n 6
  fi
  echo "formal: $line"
  summary+=("$line")
done <"$list"

echo "formal: results"
for line in "${summary[@]}"; do
  echo "  $line"
done
echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
