#!/usr/bin/env bash
# Poppy run of one test

set -u
dir=$1
top=$2
flist=$3
seed=$4
shift 4

plusargs=()
cfiles=()
for token in "$@"; do
  case $token in
    c=*) cfiles+=("${token#c=}") ;;
    +*) plusargs+=("$token") ;;
    *) echo "sim.sh: unknown token $token" >&2; exit 2 ;;
  esac
done

# Name the design's modules for the random start state
random_state=(--two-state=random:"$seed")
for module in $(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' rtl/*.sv rtl/reduce/*.sv rtl/cc/*.sv rtl/sim/*.sv 2>/dev/null); do
  random_state+=(--two-state-module "$module")
done

echo "poppy sim -f $flist ${cfiles[*]} --top $top --seed $seed ${plusargs[*]}"
exec poppy sim -f "$flist" "${cfiles[@]}" --top "$top" --seed "$seed" \
  --threads 1 --build-threads 1 --cache "${SIM_CACHE:-$dir/cache}" \
  "${random_state[@]}" "${plusargs[@]}"
