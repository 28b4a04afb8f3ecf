#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the reply staging group testbench
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_sc_stage
mkdir -p "$out"
cd "$root"
filter=${1:-}

# The group runs on the SRAM macro models, so a read and a write of one row
# in one cycle shows as unknown data
sources=(
  rtl/nsk_pkg.sv
  syn/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
  syn/macros/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
  rtl/lib/nsk_ram_dp.sv
  rtl/units/nsk_sc_merge_stage.sv
  dv/unit/sc_stage/nsk_sc_stage_tb.sv
)

# Build name and members, a full group and the last group of both builds
builds=(
  "group6 6"
  "group5 5"
)
tests="line_rate one_row port_full port_failure"

pass=0
fail=0
for entry in "${builds[@]}"; do
  read -r name members <<<"$entry"
  dir=$out/$name
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 0 -Mdir "$dir" \
      -DNSK_SRAM_MACROS -GNUM_MEMBERS="$members" -MAKEFLAGS OPT_FAST=-O1 --x-assign unique --x-initial unique \
      --top-module nsk_sc_stage_tb "${sources[@]}" >"$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    for t in $tests; do echo "FAIL $name/$t (build)"; fail=$((fail + 1)); done
    continue
  fi
  for t in $tests; do
    if [ -n "$filter" ] && [[ "$name/$t" != *$filter* ]]; then continue; fi
    log=$out/${name}_$t.log
    echo "initial-state seed: 3" >"$log"
    "$dir/Vnsk_sc_stage_tb" +test="$t" +verilator+rand+reset+2 +verilator+seed+3 >>"$log" 2>&1
    if grep -q "^PASS $t" "$log" && ! grep -q -i "assert\|%Error" "$log"; then
      echo "PASS $name/$t"
      pass=$((pass + 1))
    else
      echo "FAIL $name/$t (log $log)"
      grep -m 8 -E "ERROR|FAIL|%Error|Assertion" "$log" | sed 's/^/    /'
      fail=$((fail + 1))
    fi
  done
done

echo "sc_stage: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
