#!/usr/bin/env bash
# Proof runner

set -u

list=${1:-formal/proofs.list}
out=${BUILD:-build}/formal
limit=${FORMAL_TIMEOUT:-600}
jobs=${JOBS:-6}
only=${PROOFS:-}
mkdir -p "$out"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: missing tool $tool"
    exit 1
  fi
done

# Check that each cut-down copy of a unit's definitions differs from the unit's
# own file only in its title and its sizes
check_copy() {
  local unit_file=$1 copy=$2
  shift 2
  local script=1d
  for name in "$@"; do
    script="$script;/^localparam integer $name = /d"
  done
  local unit_text copy_text
  unit_text=$(sed "$script" "$unit_file") && copy_text=$(sed "$script" "$copy") || return 1
  if [[ $unit_text != "$copy_text" ]]; then
    echo "formal: $copy no longer matches $unit_file apart from its sizes"
    return 1
  fi
}
check_copy rtl/qm/sch_qm_defs.vh formal/qm/sch_qm_defs.vh SCH_QM_BUF_CMDS SCH_QM_ENTRY_W \
  SCH_QM_QUEUE_SHARE SCH_QM_SHARE_W SCH_QM_RESERVED_W || exit 1
check_copy rtl/mov/sch_mov_defs.vh formal/mov/sch_mov_defs.vh SCH_MOV_SLOTS SCH_MOV_SLOT_W || exit 1

# Run one task in a folder of its own and print its result line
run_task() {
  local unit=$1 task=$2
  local name=${unit}_$task
  local sby_file=formal/$unit/sch_$unit.sby
  local work=$out/$name
  local log=$out/$name.log
  local start=$SECONDS rc
  if [[ ! -f $sby_file ]]; then
    echo "no proof script $sby_file" >"$log"
    rc=1
  else
    timeout "$limit" sby -f -d "$work" "$sby_file" "$task" >"$log" 2>&1
    rc=$?
  fi
  local took=$((SECONDS - start))

  # Read the method and depth from the task's own configuration
  local mode depth engine status method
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
    prove)
      if [[ $engine == "abc pdr"* ]]; then
        method="unbounded, property-directed reachability"
      else
        method="unbounded, k-induction of depth ${depth:-20}"
      fi
      ;;
    cover) method="cover, every cover statement reached within ${depth:-20} cycles" ;;
    *) method="mode ${mode:-unknown}" ;;
  esac
  [[ $status == PASS && $rc -eq 0 ]] || status="FAILED ($status)"
  echo "$name: $status, $method ($engine), $took s"
}

# Take the listed tasks, in the order PROOFS names them when it is given, so
# that a caller can start the longest first
tasks=()
listed=()
# A leading ! marks a task that is a listed known issue: it runs, and its
# failure is reported but does not fail the run
known=" "
while read -r unit task; do
  [[ -z $unit || $unit == \#* ]] && continue
  if [[ $unit == !* ]]; then
    unit=${unit#!}
    known="$known${unit}_$task "
  fi
  listed+=("$unit $task")
done <"$list"
if [[ -n $only ]]; then
  for name in $only; do
    found=0
    for entry in "${listed[@]}"; do
      read -r unit task <<<"$entry"
      if [[ ${unit}_$task == "$name" ]]; then
        tasks+=("$entry")
        found=1
      fi
    done
    if [[ $found -eq 0 ]]; then
      echo "formal: no task $name in $list"
      exit 1
    fi
  done
else
  tasks=("${listed[@]}")
fi
if [[ ${#tasks[@]} -eq 0 ]]; then
  echo "formal: no task selected"
  exit 1
fi

start=$SECONDS
results=$(mktemp "$out/results.XXXXXX")
for entry in "${tasks[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  read -r unit task <<<"$entry"
  echo "formal: ${unit}_$task started (limit ${limit} s)"
  (
    line=$(run_task "$unit" "$task")
    echo "formal: $line"
    echo "$line" >>"$results"
  ) &
done
wait

# Summarize in list order
echo "formal: results after $((SECONDS - start)) s"
passed=0
failed=0
listed_failed=0
for entry in "${tasks[@]}"; do
  read -r unit task <<<"$entry"
  line=$(grep "^${unit}_$task: " "$results")
  if [[ $known == *" ${unit}_$task "* ]]; then
    if [[ $line == "${unit}_$task: PASS,"* ]]; then
      echo "  $line (listed as a known issue, now passes)"
      passed=$((passed + 1))
    else
      echo "  $line (listed known issue)"
      listed_failed=$((listed_failed + 1))
    fi
    continue
  fi
  echo "  $line"
  if [[ $line == "${unit}_$task: PASS,"* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -E 'failed assertion|summary: .*(returned|trace)' "$out/${unit}_$task.log" | sed 's/^/    /' | head -n 6
  fi
done
rm -f "$results"
echo "formal: $passed passed, $failed failed, $listed_failed listed known issues failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
