#!/bin/bash
# Netlist against RTL equivalence
#
# Usage: tools/eqcheck.sh FILE_LIST TOP NETLIST STAGES FOLDER CELL_LIBS.. -- MACRO_LIBS..
# The equivalence tool refuses inputs in its working folder, so FOLDER gets
# the job and the log, and FOLDER/in gets the reference, netlist and hints.
# The exit code is the tool's own, and only 0 is a pass.
# The job names rst_n low as the reset, because without it the tool found no
# register pairs in sch_cpl and gave no answer.
set -euo pipefail

file_list=$1
top=$2
netlist=$3
stages=$4
folder=$5
shift 5
cell_libs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  cell_libs+=("$1")
  shift
done
shift
macro_libs=("$@")

# Start from a clean folder
rm -rf "$folder"
mkdir -p "$folder/in"

# Write the reference, with the macros as boxes
echo "eqcheck $top: reference from $file_list"
lib_words=()
for lib in "${macro_libs[@]}"; do
  lib_words+=(--lib "$lib")
done
param_words=()
for param in ${EQ_PARAMS:-}; do
  param_words+=(-G "$param")
done
gatesyn ref --top "$top" "${lib_words[@]}" "${param_words[@]}" -o "$folder/in/ref.v" \
  --findings "$folder/in/findings.txt" -D SCH_ASAP7_MACROS -f "$file_list" \
  > "$folder/ref.log" 2>&1 || { tail -n 20 "$folder/ref.log"; exit 5; }

# Copy the netlist and hints below the working folder
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/stages"

# Write the job
quoted_libs=""
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  quoted_libs+="${quoted_libs:+, }'$lib'"
done
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$quoted_libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
budget_wall_s: ${EQ_WALL:-3600}
threads: ${EQ_THREADS:-3}
report_json: report.json
JOB

# Prove
echo "eqcheck $top: $netlist, log $folder/eq.log"
status=0
(cd "$folder" && eqcheck --config job.yaml > eq.log 2>&1) || status=$?
grep "Verdict" "$folder/eq.log" | tail -n 1 || echo "eqcheck $top: no verdict in the log"
echo "$status" > "$folder/status"
exit "$status"
