#!/usr/bin/env bash
# Gate-level test run

set -u
out=build/gls
jobs=2
sim_run=""
netlist=""
synth_log=""
sources=()
lists=()

while [[ $# -gt 0 ]]; do
  case $1 in
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --sim) sim_run=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --synth-log) synth_log=$2; shift 2 ;;
    --source) sources+=("$2"); shift 2 ;;
    -*) echo "run_gls: unknown option $1" >&2; exit 2 ;;
    *) lists+=("$1"); shift ;;
  esac
done

fail() {
  echo "gls: $*" >&2
  exit 1
}

[[ -n $sim_run ]] || fail "no simulator command given (--sim)"
[[ ${#lists[@]} -gt 0 ]] || fail "no test list given"
[[ ${#sources[@]} -gt 0 ]] || fail "no synthesis inputs given (--source)"

# Refuse a netlist that is missing, came from a failed synthesis run, or is older than its inputs
[[ -f $netlist ]] || fail "no netlist at $netlist, synthesize it first"
[[ -f $synth_log ]] || fail "no synthesis log at $synth_log, synthesize the netlist first"
grep -qx 'synth: pass' "$synth_log" || fail "the last synthesis run did not pass ($synth_log)"
for source in "${sources[@]}"; do
  [[ -f $source ]] || fail "synthesis input $source not found"
  [[ $source -nt $netlist ]] && fail "$netlist is stale: $source is newer, synthesize it again"
done
cells=$(grep -cE '^  [A-Za-z][A-Za-z0-9_]* \S+ *\($' "$netlist")
[[ $cells -gt 0 ]] || fail "no cells found in $netlist"
echo "gls: netlist $netlist of $(date -u -r "$netlist" '+%Y-%m-%d %H:%M UTC'), $cells instances, newer than ${#sources[@]} synthesis inputs"

# Run every test of the lists on the netlist
mkdir -p "$out"
out=$(cd "$out" && pwd)
start=$SECONDS
export GLS_NETLIST GLS_CACHE
GLS_NETLIST=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
GLS_CACHE=$out/cache
echo "gls: running ${lists[*]} on $jobs jobs, logs in $out"
rm -rf "$out/sim"

# Report the cycle that each running test has reached, every 30 s
(
  while sleep 30; do
    while read -r _ name _; do
      log=$out/sim/$name/run.log
      [[ -f $log && ! -f $out/sim/$name/result ]] || continue
      line=$(grep -h '^\[[0-9]*\]' "$log" | tail -1)
      echo "gls: $name running, ${line:-compiling}"
    done <"$out/jobs.txt"
  done
) 2>/dev/null &
reporter=$!

dv/run_tests.sh --out "$out" --jobs "$jobs" --sim "$sim_run" "${lists[@]}"
rc=$?
kill "$reporter" 2>/dev/null

# Sum up the known-output checks of this run, and the cache's reset walks
while read -r _ name top _ _ args; do
  log=$out/sim/$name/run.log
  known=$(grep -h '^known outputs: [0-9]' "$log" 2>/dev/null | tail -1)

  # Fail a judged run that printed no summary, because its check never ran
  if [[ -n $known ]]; then
    summary=$known
  elif [[ " $args " == *" +known_outputs "* ]]; then
    summary="FAILED, no known-output summary with +known_outputs"
    rc=1
  else
    summary="no known-output summary"
  fi
  if [[ $top == tb_top ]]; then
    walk=$(grep -h 'INIT_DONE read' "$log" 2>/dev/null | head -1)
    [[ -n $walk ]] || walk=$(grep -h 'tag walk done' "$log" 2>/dev/null | head -1)
    summary+=", ${walk:-no tag walk line}"
  fi
  echo "gls: $name: $summary"
done <"$out/jobs.txt"
echo "gls: done in $((SECONDS - start)) s"
exit $rc
