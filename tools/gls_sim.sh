#!/usr/bin/env bash
# Poppy run of one test on the synthesized netlist

set -u
dir=$1
top=$2
flist=$3
seed=$4
shift 4

netlist=${GLS_NETLIST:?GLS_NETLIST names no netlist}
cell_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

plusargs=()
cfiles=()
for token in "$@"; do
  case $token in
    c=*) cfiles+=("${token#c=}") ;;
    +*) plusargs+=("$token") ;;
    *) echo "gls_sim.sh: unknown token $token" >&2; exit 2 ;;
  esac
done

# Take the kit's RVT cell models, and empty ones for fill and tap cells
cells=("$cell_dir"/asap7sc7p5t_*_RVT_*.v "$cell_dir/empty.v")
for file in "$netlist" "${cells[@]}"; do
  [[ -f $file ]] || { echo "gls_sim.sh: $file not found" >&2; exit 2; }
done

# Every flop and macro word starts unknown: no two-state start, no register init
echo "poppy sim -f $flist $netlist ${cfiles[*]} --top $top --seed $seed -nospecify ${plusargs[*]}"
exec poppy sim -f "$flist" "$netlist" "${cells[@]}" "${cfiles[@]}" --top "$top" --seed "$seed" \
  -nospecify --timescale 1ns/10ps --threads 1 --build-threads 1 \
  --cache "${GLS_CACHE:-$dir/cache}" "${plusargs[@]}"
