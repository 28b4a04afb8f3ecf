#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration and unreset flop check of one build
# =============================================================================
set -euo pipefail

build=$1
out=${BUILD_DIR:-build}/elab_$build
mkdir -p "$out"
waivers=syn/elab_waivers.txt
unreset_list=syn/unreset_flops.txt

yosys -q -l "$out/yosys.log" -p "
  read_slang -f rtl/nsk_$build.f --top nsk_top
  hierarchy -top nsk_top
  proc
  flatten
  opt_clean
  tee -o $out/check.txt check
  select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" >/dev/null

# Each finding must be listed in the waiver file with its reason
problems=$(grep -E '^Warning:' "$out/check.txt" || true)
latches=$(grep -v '^\s*$' "$out/latches.txt" || true)
unwaived=0
while IFS= read -r line; do
  [ -z "$line" ] && continue
  if ! grep -v '^\s*#' "$waivers" | grep -qF -- "$(echo "$line" | sed 's/^Warning: //')"; then
    echo "elab $build: $line"
    unwaived=$((unwaived + 1))
  fi
done <<< "$problems
$latches"

summary=$(grep -E 'Found and reported [0-9]+ problems' "$out/check.txt" || true)
if [ -z "$summary" ]; then
  echo "elab $build: check report missing"
  exit 1
fi
echo "elab $build: $summary, $(echo -n "$latches" | grep -c . || true) latch cell(s), $unwaived not waived"

# =============================================================================
# Flops without reset
# =============================================================================

flop_types='t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre'
gates='$not,$logic_not,$or,$logic_or,$reduce_or,$and,$logic_and,$reduce_and,$reduce_bool'

# The hierarchy is kept so that each flop is named by its module, and
# register arrays are read as flops. A flop has a reset when its reset, or
# its D input, comes from a reset input (rst_*, *_rst_*) through gates alone.
# The RAM models are read on their own, with their arrays left as memories,
# because those are SRAM macros in synthesis.
yosys -q -l "$out/flops.log" -p "
  read_slang -f rtl/nsk_$build.f --top nsk_top --keep-hierarchy --no-implicit-memories \
    --blackboxed-module nsk_ram_sp --blackboxed-module nsk_ram_dp
  hierarchy -top nsk_top
  proc
  opt_clean
  opt_muxtree
  opt_expr -mux_bool -mux_undef -fine
  opt_clean
  opt_dff
  opt_clean
  select -set flops $flop_types
  select -set resets w:rst_* w:*_rst_* %u %co*:+$gates
  select -set reset_flops @resets %co:+[SRST,ARST,D] @flops %i
  tee -q -o $out/flops_all.txt select -list @flops
  tee -q -o $out/flops_unreset.txt select -list @flops @reset_flops %d %co:+[Q] w:* %i
  design -reset
  read_slang rtl/nsk_pkg.sv rtl/lib/nsk_ram_sp.sv rtl/lib/nsk_ram_dp.sv --top nsk_ram_sp --top nsk_ram_dp
  proc
  memory_collect
  opt_clean
  select -set flops $flop_types
  tee -q -a $out/flops_all.txt select -list @flops
  tee -q -a $out/flops_unreset.txt select -list @flops %co:+[Q] w:* %i
" >/dev/null 2>"$out/flops.err" || { tail -n 20 "$out/flops.err"; echo "elab $build: flop scan failed"; exit 1; }

# Module and register of each unreset flop of rtl/units and rtl/lib, with
# array and generate indices dropped
names() {
  sed -E -e 's/^\\//' -e 's/^([^/$]*)(\$[^/]*)?\//\1\t/' -e 's/\\//g' -e 's/\[[0-9]+\]//g' "$1" |
    awk -F'\t' -v files="$(cd rtl && ls units lib | grep '\.sv$' | tr '\n' ' ')" '
      BEGIN { count = split(files, list, " "); for (i = 1; i <= count; i++) known[list[i]] = 1 }
      NF == 2 && (($1 ".sv") in known) { print $1 "\t" $2 }' |
    sort -u
}
if [ ! -s "$out/flops_all.txt" ] || [ ! -f "$out/flops_unreset.txt" ]; then
  echo "elab $build: flop report missing"
  exit 1
fi
found=$(names "$out/flops_unreset.txt")
listed=$(awk '!/^[[:space:]]*#/ && NF >= 3 { print $1 "\t" $2 }' "$unreset_list" | sort -u)
bad=$(awk '!/^[[:space:]]*#/ && NF > 0 && NF < 3' "$unreset_list")

errors=0
if [ -n "$bad" ]; then
  echo "elab $build: entries of $unreset_list without a reason:"
  echo "$bad" | sed 's/^/  /'
  errors=$((errors + 1))
fi
while IFS=$'\t' read -r module register; do
  [ -z "$module" ] && continue
  echo "elab $build: flop without reset not listed in $unreset_list: $module $register"
  errors=$((errors + 1))
done < <(comm -23 <(echo "$found") <(echo "$listed"))

# Both builds hold every unit, so a listed flop must be found in each
while IFS=$'\t' read -r module register; do
  [ -z "$module" ] && continue
  echo "elab $build: listed flop without reset not found: $module $register"
  errors=$((errors + 1))
done < <(comm -13 <(echo "$found") <(echo "$listed"))

echo "elab $build: $(grep -c . "$out/flops_all.txt") flop cells, $(echo -n "$found" | grep -c . || true) registers without reset in rtl/units and rtl/lib, $errors error(s)"
[ "$unwaived" -eq 0 ] && [ "$errors" -eq 0 ]
