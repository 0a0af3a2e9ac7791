#!/usr/bin/env bash
# Regression runner
#
# Reads a test list (name, testbench top, file list, seed, plusargs) and runs
# each test under the event simulator and under Verilator, or under those
# named by a sims=LIST word. A test passes when
# its simulator exits 0 and its last summary line reports at least one check
# passed and none failed. A name starting with '!' is a listed known issue: its
# failure is reported but does not fail the run. A test with the word dumps
# writes card memory dumps into a folder of its own, and the dump checker must
# pass on them too. Up to JOBS tests run at once (default: the core count),
# and each Verilator bench is built once, before its first test.

set -u

list=$1
out=${BUILD:-build}/test
sims=${SIMS:-"sim vl"}
only=${TEST:-}
jobs=${JOBS:-$(nproc)}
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
  local cmd start=$SECONDS
  echo "     build $top with Verilator"
  cmd=${VL_BUILD//@F@/$flist}
  cmd=${cmd//@T@/$top}
  cmd=${cmd//@D@/$dir}
  if bash -c "$cmd" >"$dir.build.log" 2>&1; then
    echo ok >"$dir.build.state"
    echo "     built $top in $((SECONDS - start)) s"
  else
    echo failed >"$dir.build.state"
    echo "     build of $top failed, log $dir.build.log"
  fi
}

# Run one test under one simulator and record its result
run_test() {
  local name=$1 top=$2 flist=$3 seed=$4 sim=$5 known=$6 dumps=$7 plusargs=$8 sim_extra=$9
  local log=$out/$name.$sim.log
  local dump_args="" dump_dir="" cmd rc
  local dir=$out/vl_$top

  # A Verilator test waits for its bench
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
    timeout "${TEST_TIMEOUT:-900}" bash -c "$cmd" >"$log" 2>&1
    rc=$?
  else
    if [[ $(cat "$dir.build.state") == ok ]]; then
      # shellcheck disable=SC2086
      timeout "${TEST_TIMEOUT:-900}" "$dir/sim" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 $plusargs $dump_args >"$log" 2>&1
      rc=$?
    else
      cp "$dir.build.log" "$log"
      rc=1
    fi
  fi

  # Check the card memory the test left behind
  if [[ $rc -eq 0 && $dumps -eq 1 ]]; then
    dv/top/check_dumps.sh "$dump_dir" >>"$log" 2>&1 || rc=1
  fi

  if [[ $rc -eq 0 ]] && summary_ok "$log"; then
    echo pass >"$results/$name.$sim"
    echo "pass $name ($sim) in $((SECONDS - start)) s"
  elif [[ $known -eq 1 ]]; then
    echo known >"$results/$name.$sim"
    echo "FAIL $name ($sim), listed known issue, log $log, $((SECONDS - start)) s"
  else
    echo fail >"$results/$name.$sim"
    # Print the failure and its log tail as one write, so that lines of
    # parallel tests do not land inside it
    printf '%s\n%s\n' "FAIL $name ($sim), exit $rc, log $log, $((SECONDS - start)) s" \
      "$(tail -n 5 "$log" | sed 's/^/     /')"
  fi
}

# Wait for a free job slot
wait_slot() {
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
}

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
  [[ -n $only && $name != "$only" ]] && continue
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

# Start the Verilator builds first, as they take longest
for top in "${!benches[@]}"; do
  rm -f "$out/vl_$top.build.state"
  wait_slot
  build_bench "$top" "${benches[$top]}" "$out/vl_$top" &
done

# Run the event simulator tests while the builds go on, then the others
for pass in sim vl; do
  for run in "${runs[@]}"; do
    IFS='|' read -r name top flist seed sim known dumps plusargs sim_extra <<<"$run"
    [[ $sim == "$pass" ]] || continue
    wait_slot
    run_test "$name" "$top" "$flist" "$seed" "$sim" "$known" "$dumps" "$plusargs" "$sim_extra" &
  done
done
wait

pass=$(grep -lx pass "$results"/* 2>/dev/null | wc -l)
fail=$(grep -lx fail "$results"/* 2>/dev/null | wc -l)
known_fail=$(grep -lx known "$results"/* 2>/dev/null | wc -l)
missing=$((${#runs[@]} - pass - fail - known_fail))
if [[ $missing -ne 0 ]]; then
  echo "$missing tests left no result"
  fail=$((fail + missing))
fi
echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
