#!/usr/bin/env bash
# Mutant runs

set -u
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
out=build/mutants
jobs=$(nproc)
sim_run=""
only=()

# Run one mutant: called back through xargs
if [[ ${1:-} == --one ]]; then
  id=$2
  IFS=$'\t' read -r _ _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$MUT_OUT/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  status() {
    printf '%s\t%s\n' "$id" "$1" >"$dir/status"
    printf '%-4s %-10s %s:%s %s\n' "$id" "${1%%:*}" "$file" "$line" "$test"
    exit 0
  }

  # Copy rtl/ and link everything else
  for entry in "$root"/* "$root"/.[!.]*; do
    name=$(basename "$entry")
    case $name in
      rtl) cp -r "$entry" "$dir/rtl" ;;
      build | .git) ;;
      *) ln -s "$entry" "$dir/$name" ;;
    esac
  done

  # Apply the fault to its line
  current=$(sed -n "${line}p" "$dir/$file")
  [[ $current == "$old" ]] || status "line-gone: $file:$line no longer holds the old text"
  awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' "$root/$file" >"$dir/$file"
  cmp -s "$root/$file" "$dir/$file" && status "unchanged: the new text equals the old"

  # Check that the mutant builds, in the block that holds its file
  top=frb_top
  flist=rtl/frb_sim.f
  case $file in
    rtl/reduce/*) top=frb_reduce flist=rtl/frb_reduce_sim.f ;;
    rtl/cc/*) top=frb_cc flist=rtl/frb_cc_sim.f ;;
  esac
  if ! (cd "$dir" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module "$top" \
    -f "$flist") >"$dir/build.log" 2>&1; then
    status "no-build: see $dir/build.log"
  fi

  # Run its test: only an error reported by the testbench counts as a kill
  list=$(grep -l -E "^$test[[:space:]]" dv/*/tests.txt dv/unit/*/tests.txt 2>/dev/null | head -1)
  [[ -n $list ]] || status "no-test: $test is in no test list"
  (cd "$dir" && dv/run_tests.sh --out "$dir/test" --jobs 1 --sim "$MUT_SIM" --known /dev/null \
    --filter "^$test\$" "$list") >"$dir/run.log" 2>&1
  result=$(cat "$dir/test/sim/$test/result" 2>/dev/null || echo "none")
  log=$dir/test/sim/$test/run.log
  reported=0
  grep -qE '^ *(%Error|%Fatal|ERROR|FATAL|Error:|Fatal:)' "$log" 2>/dev/null && reported=1
  case $result in
    PASS*) status "survived" ;;
    *time-out*)
      [[ $reported -eq 1 ]] && status "timeout: not a kill, though the testbench reported errors before it"
      status "timeout: not a kill"
      ;;
  esac
  [[ $reported -eq 1 ]] && status "killed"
  status "no-verdict: $result"
fi

while [[ $# -gt 0 ]]; do
  case $1 in
    --sim) sim_run=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    -*) echo "run_mutants: unknown option $1" >&2; exit 2 ;;
    *) only+=("$1"); shift ;;
  esac
done
[[ -n $sim_run ]] || { echo "run_mutants: no simulator command given (--sim)" >&2; exit 2; }
[[ -f $table ]] || { echo "run_mutants: $table is missing" >&2; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Keep the rows whose test passes on the design as it is
tests=$(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $7 }' "$table" | sort -u)
: >"$out/clean.txt"
for test in $tests; do
  list=$(grep -l -E "^$test[[:space:]]" dv/*/tests.txt dv/unit/*/tests.txt 2>/dev/null | head -1)
  if [[ -z $list ]]; then
    echo "$test missing" >>"$out/clean.txt"
    continue
  fi
  dv/run_tests.sh --out "$out/clean" --jobs "$jobs" --sim "$sim_run" --known /dev/null \
    --filter "^$test\$" "$list" >"$out/clean-$test.log" 2>&1
  if grep -q '^PASS' "$out/clean/sim/$test/result" 2>/dev/null; then
    echo "$test pass" >>"$out/clean.txt"
  else
    echo "$test fail" >>"$out/clean.txt"
  fi
done

ids=()
not_run=0
while IFS=$'\t' read -r id _ _ _ _ _ test; do
  [[ $id =~ ^[0-9]+$ ]] || continue
  if [[ ${#only[@]} -gt 0 && ! " ${only[*]} " == *" $id "* ]]; then
    continue
  fi
  if grep -q "^$test pass" "$out/clean.txt"; then
    ids+=("$id")
  else
    echo "$id    not run    its test $test does not pass on the design as it is"
    not_run=$((not_run + 1))
  fi
done <"$table"

# Give each mutant a shorter wall-clock limit than the test suite
export TEST_TIMEOUT=${TEST_TIMEOUT:-300}
export MUT_OUT=$out
export MUT_SIM=$sim_run
echo "running ${#ids[@]} mutants on $jobs jobs, logs in $out"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$0" --one {}

# Sum up against the waivers
killed=0
survived=0
other=0
unwaived=0
for id in "${ids[@]}"; do
  verdict=$(cut -f2 "$out/$id/status" 2>/dev/null || echo "no-verdict")
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      grep -q "^$id[[:space:]]" "$waivers" 2>/dev/null || unwaived=$((unwaived + 1))
      ;;
    *) other=$((other + 1)) ;;
  esac
done
# Allow two waivers for each block's rows
waived_cache=0
waived_reduce=0
waived_cc=0
while read -r id _; do
  [[ $id =~ ^[0-9]+$ ]] || continue
  file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
  case $file in
    rtl/reduce/*) waived_reduce=$((waived_reduce + 1)) ;;
    rtl/cc/*) waived_cc=$((waived_cc + 1)) ;;
    *) waived_cache=$((waived_cache + 1)) ;;
  esac
done <"$waivers"
echo "mutants: $killed killed, $survived survived ($unwaived not waived), $other without a verdict," \
  "$not_run not run, $waived_cache waivers of the cache, $waived_reduce of the reduction engine," \
  "$waived_cc of the congestion-control engine"
[[ $unwaived -eq 0 && $other -eq 0 && $not_run -eq 0 && $waived_cache -le 2 && $waived_reduce -le 2 &&
  $waived_cc -le 2 && ${#ids[@]} -gt 0 ]]
