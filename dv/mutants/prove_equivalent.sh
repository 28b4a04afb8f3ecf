#!/usr/bin/env bash
# =============================================================================
# prove_equivalent.sh : sequential equivalence of a reset-value mutant
# =============================================================================
# Usage: dv/mutants/prove_equivalent.sh <id> <cycles>
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

id=${1:?usage: prove_equivalent.sh <id> <cycles>}
cycles=${2:?usage: prove_equivalent.sh <id> <cycles>}
work=${BUILD_DIR:-$root/build}/equivalence/$id
rm -rf "$work"
mkdir -p "$work"

row=$(awk -F'\t' -v id="$id" '$1 == id' "${MUTANT_TABLE:-dv/mutants/mutants.tsv}")
if [ -z "$row" ]; then
  echo "equivalence $id: no such row"
  exit 1
fi
file=$(echo "$row" | cut -f4)
line=$(echo "$row" | cut -f5)
old=$(echo "$row" | cut -f6)
module=$(basename "$file" .sv)
reset=$(grep -m1 -oE 'input +logic +[a-z_]*rst[a-z_]*_n' "$file" | awk '{print $NF}')
if [ -z "$reset" ]; then
  echo "equivalence $id: no reset input in $file"
  exit 1
fi

if ! python3 dv/mutants/mutate.py apply "$file" "$line" "$old" "$work/mutant.sv"; then
  echo "equivalence $id: line gone"
  exit 1
fi
sed -i "s/^module $module\b/module ${module}_mutant/" "$work/mutant.sv"
libs="rtl/nsk_pkg.sv $(ls rtl/lib/*.sv | tr '\n' ' ')"

# Both copies start from one reset cycle. The first check compares every
# output from then on, with reset free. The second exposes every flop and
# asks for identical state after the given cycles without reset, from which
# point the two copies cannot diverge. The third shows that the constraints
# of the second can be met and that the copies do differ right after reset.
last=$((cycles + 1))
held=""
for step in $(seq 2 "$last"); do held="$held -set-at $step in_$reset 1"; done

cat >"$work/prove.ys" <<EOF
read_slang $libs $file --top $module
hierarchy -top $module
proc
flatten
rename $module gold
hierarchy -top gold
opt -fast
design -stash gold_design
read_slang $libs $work/mutant.sv --top ${module}_mutant
hierarchy -top ${module}_mutant
proc
flatten
rename ${module}_mutant gate
hierarchy -top gate
opt -fast
design -copy-from gold_design -as gold gold
async2sync
opt -fast
dffunmap
copy gold gold_state
copy gate gate_state
expose -dff gold_state
expose -dff gate_state
miter -equiv -flatten gold gate miter_out
miter -equiv -flatten gold_state gate_state miter_state
tee -o $work/outputs.txt sat -seq $last -set-at 1 in_$reset 0 -prove trigger 0 -prove-skip 1 miter_out
tee -o $work/state.txt sat -seq $last -set-at 1 in_$reset 0 $held -prove trigger 0 -prove-skip $cycles miter_state
tee -o $work/differ.txt sat -seq 2 -set-at 1 in_$reset 0 -set-at 2 in_$reset 1 -set-at 2 trigger 1 miter_state
EOF

if ! TMPDIR=/tmp TERM=xterm timeout "${EQUIV_TIMEOUT:-1200}" yosys -q -l "$work/yosys.log" "$work/prove.ys" >/dev/null 2>&1; then
  echo "equivalence $id: yosys failed or timed out, see $work/yosys.log"
  exit 1
fi

ok=1
grep -q 'SAT proof finished - no model found: SUCCESS' "$work/outputs.txt" || ok=0
grep -q 'SAT proof finished - no model found: SUCCESS' "$work/state.txt" || ok=0
grep -q 'SAT solving finished - model found' "$work/differ.txt" || ok=0
if [ $ok -eq 1 ]; then
  echo "equivalence $id: proved ($module, state equal $cycles cycles after reset)"
else
  echo "equivalence $id: not proved, see $work"
  exit 1
fi
