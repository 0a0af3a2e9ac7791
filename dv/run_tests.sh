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
# pass on them too.

set -u

list=$1
out=${BUILD:-build}/test
sims=${SIMS:-"sim vl"}
only=${TEST:-}
mkdir -p "$out"

pass=0
fail=0
known_fail=0
declare -A built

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
    log=$out/$name.$sim.log
    echo "run  $name ($sim)"

    # Give the bench a fresh folder for its memory dumps
    dump_args=""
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
      key="$top:$flist"
      dir=$out/vl_$top
      if [[ -z ${built[$key]:-} ]]; then
        echo "     build $top with Verilator"
        cmd=${VL_BUILD//@F@/$flist}
        cmd=${cmd//@T@/$top}
        cmd=${cmd//@D@/$dir}
        if bash -c "$cmd" >"$out/vl_$top.build.log" 2>&1; then
          built[$key]=ok
        else
          built[$key]=failed
        fi
      fi
      if [[ ${built[$key]} == ok ]]; then
        timeout "${TEST_TIMEOUT:-900}" "$dir/sim" +verilator+seed+"$seed" \
          +verilator+rand+reset+2 $plusargs $dump_args >"$log" 2>&1
        rc=$?
      else
        cp "$out/vl_$top.build.log" "$log"
        rc=1
      fi
    fi

    # Check the card memory the test left behind
    if [[ $rc -eq 0 && $dumps -eq 1 ]]; then
      dv/top/check_dumps.sh "$dump_dir" >>"$log" 2>&1 || rc=1
    fi

    if [[ $rc -eq 0 ]] && summary_ok "$log"; then
      pass=$((pass + 1))
      echo "pass $name ($sim)"
    elif [[ $known -eq 1 ]]; then
      known_fail=$((known_fail + 1))
      echo "FAIL $name ($sim), listed known issue, log $log"
    else
      fail=$((fail + 1))
      echo "FAIL $name ($sim), exit $rc, log $log"
      tail -n 5 "$log" | sed 's/^/     /'
    fi
  done
done <"$list"

echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
