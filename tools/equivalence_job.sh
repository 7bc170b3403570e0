#!/usr/bin/env bash
# usage: equivalence_job.sh TOP INPUT_DIR WALL_SECONDS THREADS
# writes the eqcheck job of the routed netlist against the reference, paths relative to the folder above the inputs
set -euo pipefail
top=$1 dir=$2 wall=$3 threads=$4
inputs=$(basename "$dir")

libraries=()
for lib in "$dir"/*.lib; do
  libraries+=("'$inputs/$(basename "$lib")'")
done
[ "${#libraries[@]}" -gt 0 ] || { echo "no Liberty file in $dir" >&2; exit 1; }

# the macros are library cells without a function, so both sides are compared at their pins
cat << JOB
input_paths:
  - ['$inputs/reference.v', '$inputs/reference.v.boxes']
  - ['$inputs/routed.v', '$inputs/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libraries[*]}" | sed 's/,/, /g')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['$inputs/stages']
budget_wall_s: $wall
threads: $threads
report_json: report.json
JOB
