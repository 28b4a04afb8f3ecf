#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every SymbiYosys proof and its simulation twin
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build}/formal
mkdir -p "$out"

pass=0; fail=0; xfail=0
known=formal/known_failures.txt
while read -r sby_file task; do
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  work=$(realpath -m "$out/${name}_$task")
  if [ ! -f "$sby_file" ]; then
    echo "FAIL  $name $task (file missing)"
    fail=$((fail + 1))
    continue
  fi
  if (cd "$dir" && timeout "${FORMAL_TIMEOUT:-2400}" sby -f -d "$work" "$(basename "$sby_file")" "$task") >"$out/${name}_$task.log" 2>&1 \
     && grep -q 'DONE (PASS' "$out/${name}_$task.log"; then
    wall=$(grep -m1 -oE 'Elapsed clock time .* \(([0-9]+)\)' "$out/${name}_$task.log" | grep -oE '[0-9]+\)$' | tr -d ')')
    cpu=$(grep -m1 -oE 'Elapsed process time .* \(([0-9]+)\)' "$out/${name}_$task.log" | grep -oE '[0-9]+\)$' | tr -d ')')
    echo "PASS  $name $task: $(grep -m1 -oE 'successful proof[^.]*|reached cover[^ ]*|DONE \(PASS[^)]*\)' "$out/${name}_$task.log"), ${wall:-?} s wall, ${cpu:-?} s process"
    pass=$((pass + 1))
  elif grep -q 'DONE (FAIL' "$out/${name}_$task.log" \
       && grep -v '^\s*#' "$known" | awk '{print $1, $2}' | grep -qx "$sby_file $task"; then
    wall=$(grep -m1 -oE 'Elapsed clock time .* \(([0-9]+)\)' "$out/${name}_$task.log" | grep -oE '[0-9]+\)$' | tr -d ')')
    echo "XFAIL $name $task: $(grep -m1 -oE 'failed assertion [^ ]*' "$out/${name}_$task.log"), known issue, ${wall:-?} s wall"
    xfail=$((xfail + 1))
  else
    echo "FAIL  $name $task (log $out/${name}_$task.log)"
    fail=$((fail + 1))
  fi
done < <(grep -v '^\s*#' formal/tasks.txt | grep -v '^\s*$')

# Simulation twins: the same properties as concurrent SVA in Verilator, from
# random initial state on a fixed seed
for sim_file in formal/*/*_sim.sv; do
  [ -e "$sim_file" ] || continue
  dir=$(dirname "$sim_file")
  top=$(basename "$sim_file" .sv)
  files=$(cat "$dir/sim_files.f")
  start=$SECONDS
  echo "initial-state seed: 1" >"$out/$top.log"
  if verilator --binary --timing --assert -Wno-fatal -j 2 --x-assign unique --x-initial unique \
       -Mdir "$out/$top" --top-module "$top" $files "$sim_file" >"$out/$top.build.log" 2>&1 \
     && "$out/$top/V$top" +verilator+rand+reset+2 +verilator+seed+1 >>"$out/$top.log" 2>&1 \
     && grep -q '^PASS' "$out/$top.log"; then
    echo "PASS  $top: $(grep -m1 '^PASS' "$out/$top.log"), $((SECONDS - start)) s wall with its build"
    pass=$((pass + 1))
  else
    echo "FAIL  $top (log $out/$top.log)"
    fail=$((fail + 1))
  fi
done

echo "known issues: $xfail listed task(s) failed as expected (see doc/known_issues.rst)"
echo "formal: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
