#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail

build=$1
out=${BUILD_DIR:-build}/elab_$build
mkdir -p "$out"
waivers=syn/elab_waivers.txt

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
[ "$unwaived" -eq 0 ]
