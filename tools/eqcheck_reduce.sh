#!/usr/bin/env bash
# eqcheck of the routed reduction engine against its RTL

set -eu -o pipefail
synth_dir=$1
netlist=$2
work=$3
wall_s=${4:-3600}

# Keep the inputs in a real folder one level below the working folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
for file in "$synth_dir/libs.txt" "$synth_dir/sources.txt" "$netlist"; do
  [ -f "$file" ] || { echo "eqcheck_reduce: $file is missing"; exit 1; }
done
[ -d "$synth_dir/stages" ] || { echo "eqcheck_reduce: $synth_dir/stages is missing"; exit 1; }

mapfile -t libs <"$synth_dir/libs.txt"
mapfile -t sources <"$synth_dir/sources.txt"
lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done

# Write the reference
echo "eqcheck_reduce: reference of frb_reduce"
gatesyn ref --top frb_reduce "${lib_args[@]}" --ignore-assertions \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "${sources[@]}"
cp "$netlist" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# An x of the reference may take any value, as its findings name an x constant
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'frb_reduce'
verilog_design2_top: 'frb_reduce'
liberty_files: [$lib_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: 2
budget_wall_s: $wall_s
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

echo "eqcheck_reduce: eqcheck of $netlist"
cd "$work"
set +e
eqcheck --config job.yaml
status=$?
set -e
if [ $status -eq 0 ]; then
  echo "eqcheck_reduce: equivalent"
else
  echo "eqcheck_reduce: FAILED with exit $status, see $work/eqcheck.log"
fi
exit $status
