#!/bin/sh
# Model check runs
#
# Each argument is a model name with optional constant overrides, for example
#   model/check.sh sch_protocol:ERRORS=0 sch_fau_pipe:ENDLESS=true,VALS=1
# A leading ! marks a run that must find a violation, such as a model with one
# of its fixes turned off. Work files go to $MODEL_BUILD (default build/model).

set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-build/model}
mkdir -p "$build"
passed=0
failed=0

for run in "$@"; do
    expect=pass
    case $run in "!"*) expect=violation; run=${run#!} ;; esac
    model=${run%%:*}
    overrides=
    case $run in *:*) overrides=${run#*:} ;; esac
    name=$model$(echo "$overrides" | tr ',=' '_-' | sed 's/^./_&/')
    src=$build/$name.m

    # Apply constant overrides
    cp "$here/$model.m" "$src"
    for setting in $(echo "$overrides" | tr ',' ' '); do
        key=${setting%%=*}
        value=${setting#*=}
        if ! grep -q "^  $key: " "$src"; then
            echo "FAIL  $name: no constant $key"
            failed=$((failed + 1))
            continue 2
        fi
        sed -i "s/^  $key: .*;/  $key: $value;/" "$src"
    done

    # Generate, compile and run the verifier
    echo "run   $name"
    if ! rumur --deadlock-detection off -o "$build/$name.c" "$src" ||
        ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
        echo "FAIL  $name: does not build"
        failed=$((failed + 1))
        continue
    fi
    start=$(date +%s)
    "$build/$name" > "$build/$name.log" 2>&1
    status=$?
    seconds=$(( $(date +%s) - start ))
    states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$build/$name.log" | tail -1)
    found=$(awk '/error trace for the error/ { getline; getline; print; exit }' \
        "$build/$name.log" | sed 's/^[[:space:]]*//')
    if [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
        outcome=pass
    elif grep -q 'error(s) found' "$build/$name.log"; then
        outcome=violation
    else
        outcome=abort
    fi

    # Compare with the expected outcome
    if [ $outcome = $expect ] && [ $outcome = pass ]; then
        echo "pass  $name: $states in $seconds s"
        passed=$((passed + 1))
    elif [ $outcome = $expect ]; then
        echo "pass  $name: violation found as expected in $seconds s: $found"
        passed=$((passed + 1))
    else
        echo "FAIL  $name: expected $expect, got $outcome: $found"
        echo "      trace in $build/$name.log"
        failed=$((failed + 1))
    fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
