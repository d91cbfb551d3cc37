#!/usr/bin/env bash
# eqcheck of a routed block against its RTL

set -eu -o pipefail
top=$1
synth_dir=$2
netlist=$3
work=$4
wall_s=$5
shift 5
params=()
for param in "$@"; do
  params+=(-G "$param")
done

# Keep the inputs in a real folder one level below the working folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
for file in "$synth_dir/libs.txt" "$synth_dir/sources.txt" "$netlist"; do
  [ -f "$file" ] || { echo "eqcheck_block: $file is missing"; exit 1; }
done
[ -d "$synth_dir/stages" ] || { echo "eqcheck_block: $synth_dir/stages is missing"; exit 1; }

mapfile -t libs <"$synth_dir/libs.txt"
mapfile -t sources <"$synth_dir/sources.txt"
lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done

# Write the reference at the size the netlist was built for
echo "eqcheck_block: reference of $top${*:+ with $*}"
gatesyn ref --top "$top" "${lib_args[@]}" "${params[@]}" --ignore-assertions \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "${sources[@]}"
cp "$netlist" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# An x of the reference may take any value, as the findings name x and full_case items
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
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

echo "eqcheck_block: eqcheck of $netlist"
cd "$work"
set +e
eqcheck --config job.yaml
status=$?
set -e
if [ $status -eq 0 ]; then
  echo "eqcheck_block: equivalent"
else
  echo "eqcheck_block: FAILED with exit $status, see $work/eqcheck.log"
fi
exit $status
