#!/usr/bin/env bash
# Draws one-line RTL faults into dv/mutants.tsv, or applies each to a copy of the tree and runs its test.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants.tsv
proofs=$root/dv/mutant_proofs.txt
waivers=$root/dv/mutant_waivers.txt
cd "$root"

# FAULT OPERATORS, tried in this order
operators=(
  '==@!='
  '!=@=='
  '&&@||'
  '||@&&'
  '>=@>'
  ' < @ <= '
  ' + @ - '
  ' - @ + '
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' & @ | '
  ' | @ & '
  '!@'
  '~@'
)

eligible_lines() {
  # Statement lines of logic: no comments, declarations, assertions, ports or simulation-only blocks
  awk '/^`ifndef SYNTHESIS/ { skip = 1 } !skip { printf "%d:%s\n", NR, $0 } /^`endif/ { skip = 0 }' "$1" \
    | grep -E '^[0-9]+:.*(<=|=|\bif\b|\?)' \
    | grep -vE '^\s*[0-9]+:\s*(//|`|localparam|parameter|typedef|input|output|logic|import|module|endmodule|assert|assume|cover|property|a_|[A-Za-z_]+\s*:\s*assert)' \
    | grep -vE '(\$|\|->|\|=>|##)'
}

# Common modules are tested by the testbench of their group
test_for() {
  case "$1" in
    */flt_crc.sv) echo dv/unit/common_crc ;;
    */flt_csum_acc.sv) echo dv/unit/common_csum ;;
    */flt_fifo.sv | */flt_skid.sv | */flt_rst_sync.sv) echo dv/unit/common_fifo ;;
    */flt_round_robin.sv | */flt_bufmgr_read_arb.sv | */flt_bufmgr_walk_arb.sv) echo dv/unit/bufmgr_arb ;;
    */flt_toe_desc_arb.sv | */flt_toe_steal.sv) echo dv/unit/bufmgr_clients ;;
    */flt_tso_pair.sv) echo dv/unit/tso ;;
    */flt_conn_tx.sv) echo dv/unit/conn ;;
    */flt_place_lookup.sv) echo dv/unit/place ;;
    */flt_frag_rx.sv) echo dv/unit/frag ;;
    rtl/common/*) echo dv/unit/common_ecc ;;
    */flt_ctrl_regs.sv | */flt_ctrl_time.sv) echo dv/unit/ctrl_regs ;;
    */flt_ctrl_cmd.sv) echo dv/unit/ctrl_cmd ;;
    */flt_ctrl_ctr.sv | */flt_ctrl_ctr_bank.sv) echo dv/unit/ctrl_ctr ;;
    rtl/top/* | */flt_rx_dispatch.sv) echo dv/unit/toe ;;
    *) echo "dv/unit/$2" ;;
  esac
}

draw() {
  unit=$1
  shift
  if [ ! -f "$table" ]; then
    {
      echo "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.sh applies to a copy of"
      echo "# the RTL and runs against the named testbench; the product RTL never contains them. Rows are drawn"
      echo "# with shuf, two per unit (one in control logic, one in data), and later draws only add rows."
      printf '# id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
    } > "$table"
  fi
  for class in control data; do
    candidates=$(for f in "$@"; do eligible_lines "$f" | sed "s|^|$f:|"; done)
    if [ "$class" = control ]; then
      candidates=$(grep -E '\b(if|case|else)\b|\?|_valid|_ready|state' <<< "$candidates")
    else
      candidates=$(grep -vE '\b(if|case|else)\b|\?|_valid|_ready|state' <<< "$candidates")
    fi
    picked=""
    while read -r entry; do
      file=${entry%%:*}; rest=${entry#*:}; line=${rest%%:*}; text=${rest#*:}
      for op in "${operators[@]}"; do
        from=${op%%@*}; to=${op#*@}
        if [[ "$text" == *"$from"* ]]; then
          # A change inside a cast width makes a width error, not a fault
          after=${text#*"$from"}
          [[ "$after" =~ ^[^\(\)]*\)\' ]] && continue
          new=${text/"$from"/"$to"}
          picked="$file	$line	$class	$text	$new"
          break
        fi
      done
      [ -n "$picked" ] && break
    done < <(shuf --random-source=<(yes "$unit$class") <<< "$candidates")
    [ -n "$picked" ] || { echo "no $class line found for $unit"; exit 1; }
    # Rows that left the table keep their numbers, so a new row takes the next after the highest
    id=$(( $(grep -v '^#' "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1) + 1 ))
    printf 'M%02d\t%s\t%s\t%s\n' "$id" "$unit" "$picked" "$(test_for "${picked%%	*}" "$unit")" >> "$table"
  done
}

# Sources of the whole design, with paths from the given tree
design_files() {
  local tree=$1 list=$2 line
  while read -r line; do
    case "$line" in
      "-f "*) design_files "$tree" "${line#-f }" ;;
      -* | +* | "") ;;
      *) echo "$tree/$line" ;;
    esac
  done < "$tree/$list"
}

# Equivalence of the mutated module with the original, by eqy on the module alone. async2sync turns each
# asynchronous reset into logic in front of its register, so a changed reset value is compared like any
# other logic. Partitions go to yosys SAT first and to ABC's PDR when SAT does not finish within 5 s.
prove() {
  local id=$1 top=$2 work=$3 read
  read="read_slang --ignore-assertions --top $top"
  cat > "$work/proof.eqy" <<EOF
[gold]
$read $(design_files "$root" rtl/flt_toe.f | tr '\n' ' ')
prep -top $top
async2sync

[gate]
$read $(design_files "$work" rtl/flt_toe.f | tr '\n' ' ')
prep -top $top
async2sync

[strategy sat]
use sat
depth 1
timeout 5

[strategy abc]
use sby
depth 1
engine abc pdr
EOF
  if (cd "$work" && eqy -f proof.eqy -d proof -j 4 >proof.log 2>&1) &&
      grep -q 'Successfully proved designs equivalent' "$work/proof.log"; then
    echo "MUTANT $id EQUIVALENT: proved by eqy on $top"
  else
    echo "MUTANT $id SURVIVED: eqy does not prove $top equivalent (see build/mutants/$id/proof.log)"
  fi
}

run_one() {
  IFS=$'\t' read -r id unit file line class old new test <<< "$1"
  work=$root/build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$root/scripts" "$work/"
  # A line that moved or was reformatted is found again as the nearest line holding the drawn text, with
  # runs of blank space matched loosely, and only the changed part of the line is replaced
  if ! OLD="$old" NEW="$new" LINE="$line" python3 - "$work/$file" <<'PY'
import os, re, sys
path = sys.argv[1]
old, new, want = os.environ['OLD'], os.environ['NEW'], int(os.environ['LINE'])
lines = open(path).read().split('\n')
head = 0
while head < min(len(old), len(new)) and old[head] == new[head]:
    head += 1
tail = 0
while tail < min(len(old), len(new)) - head and old[len(old) - 1 - tail] == new[len(new) - 1 - tail]:
    tail += 1
def loose(text):
    return r'\s+'.join(re.escape(part) for part in re.split(r'\s+', text))
pattern = re.compile('^' + loose(old[:head]) + '(' + loose(old[head:len(old) - tail]) + ')' + loose(old[len(old) - tail:]) + '$')
hits = [n for n, text in enumerate(lines) if pattern.match(text)]
if not hits:
    sys.exit(1)
index = min(hits, key=lambda n: abs(n + 1 - want))
match = pattern.match(lines[index])
lines[index] = lines[index][:match.start(1)] + new[head:len(new) - tail] + lines[index][match.end(1):]
open(path, 'w').write('\n'.join(lines))
PY
  then
    echo "MUTANT $id ERROR: $file no longer holds the drawn text"
    return
  fi
  # A row proved equivalent runs its proof instead of its test
  if grep -q "^$id	" "$proofs" 2>/dev/null; then
    prove "$id" "$(grep "^$id	" "$proofs" | cut -f2)" "$work"
    return
  fi
  output=$(STOP_ON_FAIL=1 "$work/scripts/unit_test.sh" "$work/$test" 2>&1)
  if grep -q ': build' <<< "$output"; then
    echo "MUTANT $id ERROR: does not build"
  elif grep -q 'wall-clock timeout' <<< "$output"; then
    echo "MUTANT $id ERROR: wall-clock timeout is no kill"
  elif grep -q '^FAIL' <<< "$output"; then
    echo "MUTANT $id KILLED by $test"
    # A killed mutant's copy and builds take up to 1.5 GB each; only the others are kept to be read
    rm -rf "$work"
  elif grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "MUTANT $id WAIVED: $(grep "^$id	" "$waivers" | cut -f2)"
  else
    echo "MUTANT $id SURVIVED $unit $file:$line"
  fi
}

run() {
  [ -f "$table" ] || { echo "no mutant table"; echo "0 passed, 1 failed"; exit 1; }
  mkdir -p "$root/build"
  # Under CI the test target's top-level runs are the longest chain, so every mutant yields the CPU to them
  [ -n "${YIELD_NICE:-}" ] && renice --priority "$YIELD_NICE" -p $$ >/dev/null
  # Rows of the top-level testbench start last, so that their builds come after the test target's builds of
  # that bench, which take both build slots at first
  grep -v '^#' "$table" | grep -v '^$' | awk -F'\t' '{ print ($8 == "dv/unit/toe" ? 1 : 0) "\t" $0 }' \
    | sort -s -t$'\t' -k1,1n | cut -f2- > "$root/build/mutant_rows.txt"
  rows=$(wc -l < "$root/build/mutant_rows.txt")
  [ "$rows" -gt 0 ] || { echo "mutant table is empty"; exit 1; }
  while IFS= read -r row; do printf '%s\0' "$row"; done < "$root/build/mutant_rows.txt" \
    | BUILD_LOCKS=${BUILD_LOCKS:-$root/build} xargs -0 -P "${MUTANT_JOBS:-$(nproc)}" -I{} "$root/scripts/mutants.sh" one {} \
    | sort | tee "$root/build/mutant_results.txt"
  killed=$(grep -c 'KILLED' "$root/build/mutant_results.txt")
  proved=$(grep -c 'EQUIVALENT' "$root/build/mutant_results.txt")
  waived=$(grep -c 'WAIVED' "$root/build/mutant_results.txt")
  other=$(( rows - killed - proved - waived ))
  echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $other not killed of $rows"
  if [ "$(grep -c '^M' "$waivers")" -gt 2 ]; then
    echo "more than two mutants waived in dv/mutant_waivers.txt"
    exit 1
  fi
  [ "$other" -eq 0 ]
}

case "${1:-}" in
  draw) shift; draw "$@" ;;
  run) run ;;
  one) run_one "$2" ;;
  *) echo "usage: mutants.sh draw UNIT FILE... | run | one ROW"; exit 2 ;;
esac
