#!/usr/bin/env bash
# Regression runner

set -u

list=$1
out=${BUILD:-build}/test
sims=${SIMS:-"sim vl"}
only=${TEST:-}
jobs=${JOBS:-$(nproc)}
times_kept=${TIMES:-dv/tests.times}
# Tests run at a lower priority than the Verilator builds, because the
# top-level build is the longest single step and every Verilator test of its
# bench waits for it
test_nice=${TEST_NICE:-10}
# Wall-clock limit of one run. The bench's own cycle watchdog catches a hang,
# so this limit only stops a run that is slow or starved of the processor.
# top_path_kicks under Verilator ran past 900 s on a loaded machine and took
# 859 s with little else running.
test_timeout=${TEST_TIMEOUT:-5400}
mkdir -p "$out"
results=$out/results
rm -rf "$results"
mkdir -p "$results"

# Check a log for a clean summary line
summary_ok() {
  local line
  line=$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' "$1" | tail -n 1)
  [[ -n $line ]] || return 1
  local passed failed
  passed=$(sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed.*/\2/' <<<"$line")
  failed=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$line")
  [[ $passed -gt 0 && $failed -eq 0 ]]
}

# Build one Verilator bench and leave ok or failed beside it
build_bench() {
  local top=$1 flist=$2 dir=$3
  local cmd start=$SECONDS state
  echo "     build $top with Verilator"
  cmd=${VL_BUILD//@F@/$flist}
  cmd=${cmd//@T@/$top}
  cmd=${cmd//@D@/$dir}
  timeout "${BUILD_TIMEOUT:-3600}" bash -c "$cmd" >"$dir.build.log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]]; then
    state=ok
    echo "     built $top in $((SECONDS - start)) s"
  else
    state=failed
    [[ $rc -eq 124 ]] && echo "build stopped after ${BUILD_TIMEOUT:-3600} s" >>"$dir.build.log"
    echo "     build of $top failed after $((SECONDS - start)) s, exit $rc, log $dir.build.log"
  fi
  echo "$state $((SECONDS - start))" >"$results/build.$top"
  echo "$state" >"$dir.build.state"
}

# Run one test under one simulator and record its result and time
run_test() {
  local name=$1 top=$2 flist=$3 seed=$4 sim=$5 known=$6 dumps=$7 plusargs=$8 sim_extra=$9
  local log=$out/$name.$sim.log
  local dump_args="" dump_dir="" cmd rc result
  local dir=$out/vl_$top

  # Wait for the bench of a Verilator test
  if [[ $sim == vl ]]; then
    while [[ ! -s $dir.build.state ]]; do sleep 1; done
  fi
  echo "run  $name ($sim)"
  local start=$SECONDS

  # Give the bench a fresh folder for its memory dumps
  if [[ $dumps -eq 1 ]]; then
    dump_dir=$out/$name.$sim.dump
    rm -rf "$dump_dir"
    mkdir -p "$dump_dir"
    dump_args="+DUMP_DIR=$dump_dir"
  fi

  if [[ $sim == sim ]]; then
    cmd=${SIM_CMD//@F@/$flist}
    cmd=${cmd//@T@/$top}
    cmd=${cmd//@S@/$seed}
    cmd=${cmd//@A@/$plusargs $dump_args $sim_extra}
    timeout "$test_timeout" nice -n "$test_nice" bash -c "$cmd" >"$log" 2>&1
    rc=$?
  elif [[ $(cat "$dir.build.state") == ok ]]; then
    # Keep the coverage data of the run for make coverage
    rm -f "$out/$name.vl.dat"
    # shellcheck disable=SC2086
    timeout "$test_timeout" nice -n "$test_nice" "$dir/sim" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$out/$name.vl.dat" \
      $plusargs $dump_args >"$log" 2>&1
    rc=$?
  else
    cp "$dir.build.log" "$log"
    rc=1
  fi

  # Check the card memory the test left behind
  if [[ $rc -eq 0 && $dumps -eq 1 ]]; then
    dv/top/check_dumps.sh "$dump_dir" >>"$log" 2>&1 || rc=1
  fi

  local took=$((SECONDS - start))
  if [[ $rc -eq 0 ]] && summary_ok "$log"; then
    result=pass
    echo "pass $name ($sim) in $took s"
  elif [[ $known -eq 1 ]]; then
    result=known
    echo "FAIL $name ($sim), listed known issue, log $log, $took s"
  else
    result=fail
    # Print the failure and its log tail as one write, so that lines of
    # parallel tests do not land inside it
    printf '%s\n%s\n' "FAIL $name ($sim), exit $rc, log $log, $took s" \
      "$(tail -n 5 "$log" | sed 's/^/     /')"
  fi
  echo "$result $took" >"$results/$name.$sim"
}

# Wait for a free job slot
wait_slot() {
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
}

# Read the seconds each run took last time, from this build folder or else
# from the kept table
declare -A expected
for file in "$times_kept" "$out/times"; do
  [[ -f $file ]] || continue
  while read -r seconds key; do
    [[ $seconds =~ ^[0-9]+$ ]] && expected[$key]=$seconds
  done <"$file"
done

# Read the list into runs, one per test and simulator
runs=()
declare -A benches
while read -r name top flist seed args; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  known=0
  if [[ $name == !* ]]; then
    known=1
    name=${name#!}
  fi
  [[ -n $only && " $only " != *" $name "* ]] && continue
  args=${args:-}

  # Split out the random initial state request, which only the event
  # simulator needs spelled out; Verilator always starts from random state
  sim_extra=""
  plusargs=""
  test_sims=$sims
  dumps=0
  for word in $args; do
    if [[ $word == dumps ]]; then
      dumps=1
    elif [[ $word == sims=* ]]; then
      wanted=${word#sims=}
      test_sims=""
      for sim in $sims; do
        [[ ,$wanted, == *,$sim,* ]] && test_sims="$test_sims $sim"
      done
    elif [[ $word == randinit=* ]]; then
      extra=${SIM_RANDOM_INIT//@S@/$seed}
      sim_extra="$sim_extra ${extra//@M@/${word#randinit=}}"
    else
      plusargs="$plusargs $word"
    fi
  done

  for sim in $test_sims; do
    runs+=("$name|$top|$flist|$seed|$sim|$known|$dumps|$plusargs|$sim_extra")
    [[ $sim == vl ]] && benches[$top]=$flist
  done
done <"$list"

# Order the runs longest first. A run with no time yet goes first, in list order.
ordered=()
while IFS= read -r line; do
  ordered+=("${line#* }")
done < <(
  for index in "${!runs[@]}"; do
    IFS='|' read -r name _ _ _ sim _ <<<"${runs[$index]}"
    printf '%d %d\n' "${expected[$name.$sim]:-100000}" "$index"
  done | sort -k1,1nr -k2,2n -s
)

# Start the Verilator builds first, the longest first, as they take longest
for top in $(for top in "${!benches[@]}"; do
  echo "${expected[build.$top]:-100000} $top"
done | sort -k1,1nr | cut -d' ' -f2); do
  rm -f "$out/vl_$top.build.state"
  wait_slot
  build_bench "$top" "${benches[$top]}" "$out/vl_$top" &
done

# Start the longest run that can start whenever a slot frees. A Verilator
# run can start once its bench is built, so the event simulator runs fill
# the slots while the builds go on.
pending=("${ordered[@]}")
while [[ ${#pending[@]} -gt 0 ]]; do
  wait_slot
  picked=-1
  for slot in "${!pending[@]}"; do
    IFS='|' read -r name top flist seed sim known dumps plusargs sim_extra <<<"${runs[${pending[$slot]}]}"
    if [[ $sim != vl || -s $out/vl_$top.build.state ]]; then
      picked=$slot
      break
    fi
  done
  if [[ $picked -lt 0 ]]; then
    wait -n || sleep 1
    continue
  fi
  run_test "$name" "$top" "$flist" "$seed" "$sim" "$known" "$dumps" "$plusargs" "$sim_extra" &
  unset 'pending[picked]'
  pending=("${pending[@]}")
done
wait

# Print where the time went and keep it for the next run's order
if compgen -G "$results/*" >/dev/null; then
  echo "time per run, longest first (seconds, result, run):"
  for file in "$results"/*; do
    read -r result seconds <"$file"
    echo "$seconds $result $(basename "$file")"
  done | sort -k1,1nr | tee "$out/times.this" | awk '{printf "  %5d  %-6s %s\n", $1, $2, $3}'
  awk '{print $1, $3}' "$out/times.this" >"$out/times.new"
  if [[ -f $out/times ]]; then
    awk 'NR == FNR { seen[$2] = 1; print; next } !($2 in seen)' "$out/times.new" "$out/times" >"$out/times.merged"
    mv "$out/times.merged" "$out/times"
  else
    mv "$out/times.new" "$out/times"
  fi
  rm -f "$out/times.this" "$out/times.new"
fi

pass=$(grep -l '^pass' "$results"/* 2>/dev/null | grep -vc '/build\.')
fail=$(grep -l '^fail' "$results"/* 2>/dev/null | grep -vc '/build\.')
known_fail=$(grep -l '^known' "$results"/* 2>/dev/null | grep -vc '/build\.')
missing=$((${#runs[@]} - pass - fail - known_fail))
if [[ $missing -ne 0 ]]; then
  echo "$missing tests left no result"
  fail=$((fail + missing))
fi
echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
