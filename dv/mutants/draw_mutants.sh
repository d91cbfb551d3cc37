#!/usr/bin/env bash
# Mutant draw

set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=${MUTANT_SEED:-20261220}
per_class=${MUTANT_PER_CLASS:-15}
add_class=${MUTANT_ADD_CLASS:-}
add_count=${MUTANT_ADD:-0}
add_files=${MUTANT_ADD_FILES:-.}

# A later draw only adds rows: MUTANT_ADD rows of class MUTANT_ADD_CLASS, from the
# files that match the pattern MUTANT_ADD_FILES (every file when it is not set)
if [[ -e $table && $add_count -eq 0 ]]; then
  echo "draw_mutants: $table exists; set MUTANT_ADD and MUTANT_ADD_CLASS to add rows"
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Collect candidate lines: statements with an operator that the list can change
control_words='valid|ready|state|count|cnt|ptr|head|tail|busy|done|en|enable|full|empty|grant|req|pend|block|cancel|last|hit|fire|stall|hold|free|alloc|wait|wake|replay|init|issue|err'
data_words='data|strb|addr|la|tag|set|way|offset|mask|image|lane|size|len|beats|beat|resp|id|arg|incr|wrap|half|row|line|bank|mode|sum|max|plru|victim'
for file in rtl/*.sv rtl/reduce/*.sv rtl/cc/*.sv; do
  case $file in
    rtl/frb_pkg.sv | rtl/frb_top.sv | rtl/frb_ram_*.sv) continue ;;
    rtl/reduce/frb_reduce_pkg.sv | rtl/reduce/frb_reduce.sv) continue ;;
    rtl/cc/frb_cc_pkg.sv | rtl/cc/frb_cc.sv) continue ;;
  esac
  awk -v file="$file" '
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(input|output|inout|logic|localparam|parameter|typedef|import|module|endmodule|function|return|for|genvar|\.|\))/ { next }
    /(assign|<=|=|if \(|\? )/ && /( == | != | && | \|\| | < | > | >= | \+ | - |1.b[01]|![a-z(]|~[a-z(]| & | \| | \^ )/ {
      line = $0
      sub(/[[:space:]]*\/\/.*$/, "", line)
      printf "%s\t%d\t%s\n", file, NR, line
    }
  ' "$file"
done >"$work/all.tsv"

# Split them into control and data lines by their names, leaving out the reset tests
grep -v 'rst_n' "$work/all.tsv" >"$work/lines.tsv" || true
grep -P "\t[^\t]*\b(\w*_)?($control_words)(_\w*)?\b[^\t]*$" "$work/lines.tsv" >"$work/control.tsv" || true
grep -v -F -x -f "$work/control.tsv" "$work/lines.tsv" |
  grep -P "\t[^\t]*\b(\w*_)?($data_words)(_\w*)?\b[^\t]*$" >"$work/data.tsv" || true
echo "draw_mutants: $(wc -l <"$work/control.tsv") control and $(wc -l <"$work/data.tsv") data lines"

# Draw each half from the fixed seed, or the added rows from a seed of their own
if [[ $add_count -gt 0 ]]; then
  awk -F'\t' '$1 ~ /^[0-9]+$/ { print $3 "\t" $4 "\t" }' "$table" >"$work/taken.tsv"
  grep -v -F -f "$work/taken.tsv" "$work/$add_class.tsv" |
    awk -F'\t' -v files="$add_files" '$1 ~ files' |
    shuf -n "$add_count" --random-source=<(yes "$seed-add-$(grep -c -E '^[0-9]+' "$table")") |
    sed "s/^/$add_class\t/" >"$work/drawn.tsv"
else
  shuf -n "$per_class" --random-source=<(yes "$seed") "$work/control.tsv" | sed 's/^/control\t/' >"$work/drawn.tsv"
  shuf -n "$per_class" --random-source=<(yes "$seed") "$work/data.tsv" | sed 's/^/data\t/' >>"$work/drawn.tsv"
fi

# Pick the test list of each unit
test_for() {
  local list
  case $1 in
    rtl/frb_axi_ingress.sv | rtl/frb_ing_*.sv | rtl/frb_order_tracker.sv) list=dv/unit/ports/tests.txt ;;
    rtl/frb_op_pool.sv | rtl/frb_tag_pipe*.sv | rtl/frb_victim_sel.sv | rtl/frb_mshr*.sv | rtl/frb_data_array.sv | rtl/frb_wbb.sv | rtl/frb_slice.sv) list=dv/slice/tests.txt ;;
    rtl/frb_regs.sv) list=dv/unit/regs/tests.txt ;;
    rtl/frb_atomic_alu.sv) list=dv/unit/alu/tests.txt ;;
    rtl/frb_atomic_unit.sv | rtl/frb_coal*.sv) list=dv/slice/tests.txt ;;
    rtl/frb_sketch*.sv) list=dv/unit/sketch/tests.txt ;;
    rtl/frb_stash*.sv) list=dv/unit/stash/tests.txt ;;
    rtl/frb_maint*.sv) list=dv/unit/maint/tests.txt ;;
    rtl/reduce/frb_reduce_alu.sv) list=dv/unit/reduce_alu/tests.txt ;;
    rtl/reduce/frb_reduce_accum.sv) list=dv/unit/reduce_accum/tests.txt ;;
    rtl/reduce/*) list=dv/reduce/tests.txt ;;
    rtl/cc/frb_cc_rate.sv | rtl/cc/frb_cc_recip.sv) list=dv/unit/cc_rate/tests.txt ;;
    rtl/cc/frb_cc_sched.sv) list=dv/unit/cc_sched/tests.txt ;;
    rtl/cc/*) list=dv/cc/tests.txt ;;
    *) list=dv/top/tests.txt ;;
  esac
  if [[ ! -f $list ]]; then
    echo "-"
    return
  fi
  local names
  names=$(grep -v '^[[:space:]]*#' "$list" | awk 'NF >= 4 { print $1 }')
  # Take the buffer's own random test for the atomic unit
  case $1 in
    rtl/frb_atomic_unit.sv) names=$(echo "$names" | grep cb_random || echo "$names") ;;
  esac
  echo "$names" | grep -m1 rand || echo "$names" | head -1
}

# Change one operator on each line, chosen from the fixed list by the row id
from_ops=(' == ' ' != ' ' && ' ' || ' ' < ' ' > ' ' >= ' ' + ' ' - ' "1'b1" "1'b0" ' & ' ' | ' ' ^ ' '!' '~')
to_ops=(' != ' ' == ' ' || ' ' && ' ' <= ' ' >= ' ' > ' ' - ' ' + ' "1'b0" "1'b1" ' | ' ' & ' ' | ' '' '')
if [[ $add_count -gt 0 ]]; then
  id=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 > max { max = $1 } END { print max + 0 }' "$table")
else
  {
    echo "# Deliberate test bugs: each row is applied alone to a copy of rtl/ by run_mutants.sh"
    printf 'id\tclass\tfile\tline\told\tnew\ttest\n'
  } >"$table"
  id=0
fi
while IFS=$'\t' read -r class file line old; do
  id=$((id + 1))
  choices=()
  for k in "${!from_ops[@]}"; do
    case ${from_ops[$k]} in
      '!') [[ $old =~ \![a-z\(] ]] && choices+=("$k") ;;
      '~') [[ $old =~ ~[a-z\(] ]] && choices+=("$k") ;;
      *) [[ $old == *"${from_ops[$k]}"* ]] && choices+=("$k") ;;
    esac
  done
  if [[ ${#choices[@]} -eq 0 ]]; then
    echo "draw_mutants: no operator applies to $file:$line" >&2
    exit 1
  fi
  k=${choices[$((id % ${#choices[@]}))]}
  case ${from_ops[$k]} in
    '!') new=$(printf '%s' "$old" | sed -E 's/!([a-z(])/\1/') ;;
    '~') new=$(printf '%s' "$old" | sed -E 's/~([a-z(])/\1/') ;;
    *) new=${old/"${from_ops[$k]}"/"${to_ops[$k]}"} ;;
  esac
  printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$class" "$file" "$line" "$old" "$new" "$(test_for "$file")" >>"$table"
done <"$work/drawn.tsv"

echo "draw_mutants: $table now ends at row $id"
