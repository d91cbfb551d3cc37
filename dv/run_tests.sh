#!/usr/bin/env bash
# Test runner

set -u

out=build/test
jobs=$(nproc)
sim_run=""
use_sim=1
use_vlt=0
known=dv/known_failures.txt
filter=""
timeout_s=${TEST_TIMEOUT:-900}
lists=()

# Run one job: called back through xargs
if [[ ${1:-} == --job ]]; then
  kind=$2
  name=$3
  top=$4
  flist=$5
  seed=$6
  shift 6
  dir=$RUN_OUT/$kind/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$SECONDS
  plusargs=()
  for token in "$@"; do
    case $token in
      +*) plusargs+=("$token") ;;
    esac
  done

  # Start the simulation
  if [[ $kind == sim ]]; then
    timeout "$RUN_TIMEOUT" "$RUN_SIM" "$dir" "$top" "$flist" "$seed" "$@" >"$dir/run.log" 2>&1
    rc=$?
  else
    key=$(echo "$top $flist $*" | tr ' ' '\n' | grep -E '^(c=|[^+])' | md5sum | cut -c1-12)
    binary=$RUN_OUT/verilator/build/$key/sim
    if [[ ! -x $binary ]]; then
      echo "no Verilator build for $name (see $RUN_OUT/verilator/build/$key/build.log)" >"$dir/run.log"
      rc=2
    else
      timeout "$RUN_TIMEOUT" "$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" \
        "${plusargs[@]}" >"$dir/run.log" 2>&1
      rc=$?
    fi
  fi

  # Judge the log: a run that ends early without the testbench's own verdict fails
  verdict=PASS
  reason=""
  if [[ $rc -eq 124 ]]; then
    verdict=FAIL
    reason="wall-clock time-out after ${RUN_TIMEOUT}s"
  elif [[ $rc -ne 0 ]]; then
    verdict=FAIL
    reason="exit code $rc"
  elif grep -qE '^ *(%Error|%Fatal|ERROR|FATAL|Error:|Fatal:)' "$dir/run.log"; then
    verdict=FAIL
    reason="error line in log"
  elif ! grep -q 'TEST PASSED' "$dir/run.log"; then
    verdict=FAIL
    reason="no TEST PASSED line"
  fi
  if [[ $verdict == FAIL ]] && grep -q "^$name[[:space:]]" "$RUN_KNOWN" 2>/dev/null; then
    verdict=XFAIL
  elif [[ $verdict == PASS ]] && grep -q "^$name[[:space:]]" "$RUN_KNOWN" 2>/dev/null; then
    verdict=XPASS
  fi
  echo "$verdict $reason" >"$dir/result"
  printf '%-5s %-9s %-40s %4ds %s\n' "$verdict" "$kind" "$name" $((SECONDS - start)) "$reason"
  exit 0
fi

# Build one Verilator model: called back through xargs
if [[ ${1:-} == --build ]]; then
  key=$2
  top=$3
  flist=$4
  shift 4
  dir=$RUN_OUT/verilator/build/$key
  rm -rf "$dir"
  mkdir -p "$dir"
  cfiles=()
  for token in "$@"; do
    cfiles+=("${token#c=}")
  done
  start=$SECONDS
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique ${VLT_EXTRA:-} -j "$RUN_BUILD_JOBS" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --top-module "$top" -f "$flist" "${cfiles[@]}" -Mdir "$dir/obj" -o ../sim \
    >"$dir/build.log" 2>&1; then
    printf 'built  verilator %-30s %4ds\n' "$top" $((SECONDS - start))
  else
    rm -f "$dir/sim"
    printf 'FAILED verilator build of %s (%s)\n' "$top" "$dir/build.log"
  fi
  exit 0
fi

while [[ $# -gt 0 ]]; do
  case $1 in
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --sim) sim_run=$2; shift 2 ;;
    --verilator) use_vlt=1; shift ;;
    --no-sim) use_sim=0; shift ;;
    --known) known=$2; shift 2 ;;
    --filter) filter=$2; shift 2 ;;
    -*) echo "run_tests: unknown option $1" >&2; exit 2 ;;
    *) lists+=("$1"); shift ;;
  esac
done

if [[ $use_sim -eq 1 && -z $sim_run ]]; then
  echo "run_tests: no simulator command given (--sim)" >&2
  exit 2
fi
if [[ $use_vlt -eq 1 ]] && ! command -v verilator >/dev/null; then
  echo "run_tests: verilator is not on PATH" >&2
  exit 2
fi

mkdir -p "$out"
out=$(cd "$out" && pwd)
jobfile=$out/jobs.txt
buildfile=$out/builds.txt
: >"$jobfile"
: >"$buildfile"
bad=0
declare -A seen

# Read the test lists: name top filelist seed [+plusarg ...] [c=file.c ...]
for list in "${lists[@]}"; do
  lineno=0
  while IFS= read -r line || [[ -n $line ]]; do
    lineno=$((lineno + 1))
    line=${line%%#*}
    read -r -a field <<<"$line"
    [[ ${#field[@]} -eq 0 ]] && continue
    where="$list:$lineno"
    if [[ ${#field[@]} -lt 4 || ! ${field[3]} =~ ^[0-9]+$ ]]; then
      echo "FAIL  $where: cannot parse '$line'"
      bad=$((bad + 1))
      continue
    fi
    name=${field[0]}
    top=${field[1]}
    flist=${field[2]}
    seed=${field[3]}
    rest=("${field[@]:4}")
    if [[ -n ${seen[$name]:-} ]]; then
      echo "FAIL  $where: test name $name used twice"
      bad=$((bad + 1))
      continue
    fi
    seen[$name]=1
    [[ -n $filter && ! $name =~ $filter ]] && continue
    ok=1
    [[ -f $flist ]] || { echo "FAIL  $where: file list $flist not found"; ok=0; }
    cfiles=()
    for token in "${rest[@]}"; do
      case $token in
        +*) ;;
        c=*)
          cfiles+=("$token")
          [[ -f ${token#c=} ]] || { echo "FAIL  $where: ${token#c=} not found"; ok=0; }
          ;;
        *) echo "FAIL  $where: unknown token $token"; ok=0 ;;
      esac
    done
    if [[ $ok -eq 0 ]]; then
      bad=$((bad + 1))
      continue
    fi
    # xargs -L joins a line that ends in a blank to the next, so none may
    job=$(echo "$name $top $flist $seed ${rest[*]}" | sed 's/ *$//')
    [[ $use_sim -eq 1 ]] && echo "sim $job" >>"$jobfile"
    if [[ $use_vlt -eq 1 ]]; then
      echo "verilator $job" >>"$jobfile"
      key=$(echo "$top $flist ${cfiles[*]}" | tr ' ' '\n' | grep -v '^$' | md5sum | cut -c1-12)
      build=$(echo "$key $top $flist ${cfiles[*]}" | sed 's/ *$//')
      grep -q "^$key " "$buildfile" || echo "$build" >>"$buildfile"
    fi
  done <"$list"
done

total=$(wc -l <"$jobfile")
echo "running $total test runs on $jobs jobs, logs in $out"

export RUN_OUT=$out
export RUN_SIM=$sim_run
export RUN_KNOWN=$known
export RUN_TIMEOUT=$timeout_s

# Build the Verilator models
builds=$(wc -l <"$buildfile")
if [[ $builds -gt 0 ]]; then
  export RUN_BUILD_JOBS=$jobs
  echo "building $builds Verilator models"
  xargs -P "$jobs" -L 1 "$0" --build <"$buildfile"
fi

# Run every test
xargs -P "$jobs" -L 1 "$0" --job <"$jobfile"

# Sum up
passed=0
failed=$bad
xfail=0
while read -r kind name _; do
  result=$(cat "$out/$kind/$name/result" 2>/dev/null || echo "FAIL no result")
  case $result in
    PASS* | XPASS*) passed=$((passed + 1)) ;;
    XFAIL*) xfail=$((xfail + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  case $result in
    XPASS*) echo "note: $name passes in $kind but is listed in $known" ;;
    FAIL*) echo "failed: $kind $name: ${result#FAIL }" ;;
  esac
done <"$jobfile"
[[ $xfail -gt 0 ]] && echo "$xfail expected failures, listed in $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $total -gt 0 ]]
