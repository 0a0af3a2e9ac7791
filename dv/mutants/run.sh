#!/usr/bin/env bash
# Mutant runs

set -u

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-build}
out=$build/mutants
jobs=${JOBS:-$(nproc)}
results=$out/results.tsv
max_waivers=2

# A test named by MUTANT_TEST replaces the table's own, with results kept apart
if [[ -n ${MUTANT_TEST:-} ]]; then
  out=$out/$MUTANT_TEST
  results=$out/results.tsv
fi

if [[ -z ${SIM_CMD:-} ]]; then
  echo "run.sh: SIM_CMD is not set, run it through 'make mutants'"
  exit 1
fi
for tool in verilator eqy; do
  if ! command -v "$tool" >/dev/null; then
    echo "run.sh: missing tool $tool"
    exit 1
  fi
done
mkdir -p "$out"
root=$(pwd)

# Refuse a waiver list longer than the limit
waived=" "
if [[ -f $waivers ]]; then
  waived=" $(grep -v '^#' "$waivers" | cut -f 1 | tr '\n' ' ')"
fi
if (($(wc -w <<<"$waived") > max_waivers)); then
  echo "run.sh: $waivers lists more than $max_waivers waivers"
  exit 1
fi

# Put the new text at its line. A line that has moved is taken from the one
# line of the unit's RTL that still holds the old text.
plant='
import glob, os, sys
copy, path = sys.argv[1], sys.argv[2]
old, new, line = os.environ["OLD"], os.environ["NEW"], int(os.environ["LINE"])

def read(name):
    with open(os.path.join(copy, name)) as handle:
        return handle.read().split("\n")

lines = read(path) if os.path.exists(os.path.join(copy, path)) else []
if not (line <= len(lines) and lines[line - 1] == old):
    unit = os.path.dirname(path)
    hits = []
    for name in sorted(glob.glob(os.path.join(copy, unit, "*.v"))):
        name = os.path.relpath(name, copy)
        hits += [(name, n) for n, text in enumerate(read(name), 1) if text == old]
    if len(hits) != 1:
        print("line gone: %s:%d, old text found %d times in %s" % (path, line, len(hits), unit))
        sys.exit(1)
    print("moved: %s:%d is now %s:%d" % (path, line, hits[0][0], hits[0][1]))
    path, line = hits[0]
    lines = read(path)
lines[line - 1] = new
with open(os.path.join(copy, path), "w") as handle:
    handle.write("\n".join(lines))
print("planted at %s:%d" % (path, line))
'

# Prove a mutant equivalent with its eqy script, gold from the tree, gate from the copy
prove_one() {
  local id=$1 unit=$2 log=$4
  local copy
  copy=$(cd "$3" && pwd)
  local script=$root/formal/mutants/$id.eqy
  local work=$copy/build/eqy
  if [[ ! -f $script ]]; then
    echo "no proof script formal/mutants/$id.eqy" >>"$log"
    return 1
  fi
  mkdir -p "$work"
  local side tree
  for side in gold gate; do
    tree=$root
    [[ $side == gate ]] && tree=$copy
    grep -v "rtl/common/sch_ram_" "$tree/rtl/$unit/sch_$unit.f" |
      sed -n -e "s#^+incdir+#+incdir+$tree/#p" -e "s#^\([a-z]\)#$tree/\1#p" >"$work/$side.f"
  done
  sed -e "s#@GOLD@#$work/gold.f#g" -e "s#@GATE@#$work/gate.f#g" \
    -e "s#@BOXES@#$root/formal/mutants/ram_boxes.v#g" "$script" >"$work/$id.eqy"
  (cd "$work" && timeout "${PROOF_TIMEOUT:-3600}" eqy -f -j 2 "$id.eqy") >>"$log" 2>&1
  local rc=$?
  [[ $rc -eq 0 ]] && grep -q "Successfully proved designs equivalent" "$log"
}

# Run one mutant and print its result row
run_one() {
  local id=$1 kind=$2 operator=$3 file=$4 line=$5 test=$6 old=$7 new=$8
  local copy=$out/$id
  local log=$out/$id.log
  local result detail unit
  unit=$(cut -d/ -f2 <<<"$file")

  # Copy the tree without its build folders
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # Plant the fault
  if [[ $kind == baseline ]]; then
    echo "baseline, nothing planted" >"$log"
  elif ! OLD=$old NEW=$new LINE=$line python3 -c "$plant" "$copy" "$file" >"$log" 2>&1; then
    echo -e "$id\tgone\t$test\t$(tail -n 1 "$log")"
    return
  fi

  # Check that the mutant still builds
  if [[ $kind != baseline ]] && ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
    -f "rtl/$unit/sch_$unit.f" --top-module "sch_$unit") >>"$log" 2>&1; then
    echo -e "$id\tnobuild\t$test\tbuild error, see $log"
    return
  fi

  # An equivalent mutant is proved, not simulated
  if [[ $test == eqy ]]; then
    if prove_one "$id" "$unit" "$copy" "$log"; then
      echo -e "$id\tproved\t$test\tequivalent, formal/mutants/$id.eqy"
    else
      echo -e "$id\tunproved\t$test\tno proof, see $log"
    fi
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
  local failure=" [1-9][0-9]* failed|_checker\.sv:[0-9]+|cycle limit|run stopped at"
  if grep -q "^pass $test " "$log"; then
    result=survived
    detail="test passed"
    [[ $kind == baseline ]] && result=pass
    [[ $waived == *" $id "* ]] && result=waived detail="test passed, waived in $waivers"
  elif grep -q "^FAIL $test .*exit 124" "$log"; then
    result=timeout
    detail="wall-clock time-out"
  elif grep -qE "$failure" "$sim_log"; then
    result=killed
    detail=$(grep -m 1 -E "$failure" "$sim_log" | cut -c 1-100)
  else
    result=error
    detail="no failed check in $out/$id.$test.sim.log"
  fi
  echo -e "$id\t$result\t$test\t$detail"
}

# Keep the first megabyte of each test log of a settled row and free the
# disk its copy took, because the copies of eight rows at a time with their
# builds and memory dumps filled the disk of a CI machine
settle_one() {
  local id=$1 log
  local copy=$out/$id
  for log in "$copy"/build/test/*.log; do
    [[ -f $log ]] && head -c 1048576 "$log" >"$out/$id.$(basename "$log")"
  done
  rm -rf "$copy"
}
export -f run_one prove_one settle_one
export out root plant waived waivers

# Run the selected rows, a few at a time
wanted=" $* "
rows=$(grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id rest; do
  if [[ $# -eq 0 || $wanted == *" $id "* ]]; then
    printf '%s\t%s\n' "$id" "$rest"
  fi
done)
if [[ -z $rows ]]; then
  echo "run.sh: no row selected"
  exit 1
fi
if [[ -n ${MUTANT_TEST:-} ]]; then
  rows=$(awk -F'\t' -v OFS='\t' -v test="$MUTANT_TEST" '{ $6 = test; print }' <<<"$rows")
fi
echo "run.sh: $(wc -l <<<"$rows") rows, $jobs at a time"

# Run every test once unmutated too, so a test that already fails kills nothing
{
  cut -f 6 <<<"$rows" | grep -vx eqy | sort -u | while read -r test; do
    printf 'base-%s\tbaseline\tnone\tnone\t0\t%s\t-\t-\0' "$test" "$test"
  done
  while IFS= read -r row; do
    printf '%s\0' "$row"
  done <<<"$rows"
} | xargs -0 -n 1 -P "$jobs" bash -c '
  IFS=$'"'"'\t'"'"' read -r id kind operator file line test old new <<<"$1"
  echo "run  $id $operator $file:$line ($test)" >&2
  row=$(run_one "$id" "$kind" "$operator" "$file" "$line" "$test" "$old" "$new")
  settle_one "$id"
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

# Count killed, proved and waived rows as passed, and every other row as failed
echo "results in $results"
sort "$out/this_run.tsv" | awk -F'\t' '{print "  " $1 "  " $2 "  " $3}'
passed=$(awk -F'\t' '$1 !~ /^base-/ && $2 ~ /^(killed|proved|waived)$/' "$out/this_run.tsv" | wc -l)
failed=$(awk -F'\t' '$1 !~ /^base-/ && $2 !~ /^(killed|proved|waived)$/' "$out/this_run.tsv" | wc -l)
for state in killed proved waived; do
  echo "  $state: $(awk -F'\t' -v s=$state '$1 !~ /^base-/ && $2 == s' "$out/this_run.tsv" | wc -l)"
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
