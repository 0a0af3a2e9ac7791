#!/usr/bin/env bash
# Mutant runs

set -u

table=dv/mutants/mutants.tsv
build=${BUILD:-build}
out=$build/mutants
jobs=${JOBS:-4}
results=$out/results.tsv

# A test named by MUTANT_TEST replaces the table's own, with results kept apart
if [[ -n ${MUTANT_TEST:-} ]]; then
  out=$out/$MUTANT_TEST
  results=$out/results.tsv
fi

if [[ -z ${SIM_CMD:-} ]]; then
  echo "run.sh: SIM_CMD is not set, run it through 'make mutants'"
  exit 1
fi
mkdir -p "$out"
root=$(pwd)

# Put the new text at its line, or at the one line still holding the old text
plant='
import os, sys
path = sys.argv[1]
old, new, line = os.environ["OLD"], os.environ["NEW"], int(os.environ["LINE"])
lines = open(path).read().split("\n")
if line > len(lines) or lines[line - 1] != old:
    hits = [n for n, text in enumerate(lines, 1) if text == old]
    if len(hits) != 1:
        print("line gone: %s:%d" % (path, line))
        sys.exit(1)
    print("moved: line %d is now %d" % (line, hits[0]))
    line = hits[0]
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
'

# Run one mutant and print its result row
run_one() {
  local id=$1 kind=$2 operator=$3 file=$4 line=$5 test=$6 old=$7 new=$8
  local copy=$out/$id
  local log=$out/$id.log
  local result detail

  # Copy the tree without its build folders
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # Plant the fault
  if [[ $kind == baseline ]]; then
    echo "baseline, nothing planted" >"$log"
  elif ! OLD=$old NEW=$new LINE=$line python3 -c "$plant" "$copy/$file" >"$log" 2>&1; then
    echo -e "$id\tgone\t$test\t$(tail -n 1 "$log")"
    return
  fi

  # Check that the mutant still builds
  local unit
  unit=$(cut -d/ -f2 <<<"$file")
  if [[ $kind != baseline ]] && ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
    -f "rtl/$unit/sch_$unit.f" --top-module "sch_$unit") >>"$log" 2>&1; then
    echo -e "$id\tnobuild\t$test\tbuild error, see $log"
    return
  fi

  # Run the test under the simulator only
  grep -E "^!?$test[[:space:]]" "$copy/dv/tests.list" >"$copy/mutant.list"
  if [[ ! -s $copy/mutant.list ]]; then
    echo -e "$id\tnotest\t$test\ttest not in dv/tests.list"
    return
  fi
  sed -i 's/^!//' "$copy/mutant.list"

  # Cap the log at 512 MB. An assertion that fails on every cycle can write
  # gigabytes in a few minutes, and the first failures are all that is needed.
  (cd "$copy" && ulimit -f 524288 && SIMS=sim BUILD=build \
    TEST_TIMEOUT=${MUTANT_TIMEOUT:-1200} dv/run_tests.sh mutant.list) >>"$log" 2>&1

  # Sort the outcome, counting only failed checks and the watchdog as kills
  local sim_log=$copy/build/test/$test.sim.log
  local failure=" [1-9][0-9]* failed|_checker\.sv:[0-9]+|cycle limit"
  if grep -q "^pass $test " "$log"; then
    result=survived
    detail="test passed"
    [[ $kind == baseline ]] && result=pass
  elif grep -q "^FAIL $test .*exit 124" "$log"; then
    result=timeout
    detail="wall-clock time-out"
  elif grep -qE "$failure" "$sim_log"; then
    result=killed
    detail=$(grep -m 1 -E "$failure" "$sim_log" | cut -c 1-100)
  else
    result=error
    detail="no failed check in $sim_log"
  fi
  echo -e "$id\t$result\t$test\t$detail"
}
export -f run_one
export out root plant

# Run the selected rows, a few at a time
wanted=" $* "
rows=$(grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id rest; do
  if [[ $# -eq 0 || $wanted == *" $id "* ]]; then
    printf '%s\t%s\n' "$id" "$rest"
  fi
done)
if [[ -n ${MUTANT_TEST:-} ]]; then
  rows=$(awk -F'\t' -v OFS='\t' -v test="$MUTANT_TEST" '{ $6 = test; print }' <<<"$rows")
fi

# Run every test once unmutated too, so a test that already fails kills nothing
{
  cut -f 6 <<<"$rows" | sort -u | while read -r test; do
    printf 'base-%s\tbaseline\tnone\tnone\t0\t%s\t-\t-\0' "$test" "$test"
  done
  while IFS= read -r row; do
    printf '%s\0' "$row"
  done <<<"$rows"
} | xargs -0 -n 1 -P "$jobs" bash -c '
  IFS=$'"'"'\t'"'"' read -r id kind operator file line test old new <<<"$1"
  echo "run  $id $operator $file:$line ($test)" >&2
  row=$(run_one "$id" "$kind" "$operator" "$file" "$line" "$test" "$old" "$new")
  echo "$row" >&2
  echo "$row"
' _ >"$out/this_run.tsv"

# Void the kills of a test that fails unmutated
awk -F'\t' -v OFS='\t' '
  NR == FNR { if ($1 ~ /^base-/ && $2 != "pass") bad[$3] = 1; next }
  $1 !~ /^base-/ && $2 == "killed" && ($3 in bad) { $2 = "void"; $4 = "test fails unmutated" }
  { print }' "$out/this_run.tsv" "$out/this_run.tsv" >"$out/checked.tsv"
mv "$out/checked.tsv" "$out/this_run.tsv"

# Merge into the results kept across runs
touch "$results"
awk -F'\t' 'NR == FNR { fresh[$1] = 1; next } NF && !($1 in fresh)' \
  "$out/this_run.tsv" "$results" >"$out/merged.tsv"
cat "$out/this_run.tsv" >>"$out/merged.tsv"
sort -o "$results" "$out/merged.tsv"
rm -f "$out/merged.tsv"

killed=$(awk -F'\t' '$1 !~ /^base-/ && $2 == "killed"' "$out/this_run.tsv" | wc -l)
other=$(awk -F'\t' '$1 !~ /^base-/ && $2 != "killed"' "$out/this_run.tsv" | wc -l)
echo "results in $results"
awk -F'\t' '{print "  " $1 "  " $2}' "$out/this_run.tsv"
echo "$killed passed, $other failed"
