#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the register block testbench
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_regs
mkdir -p "$out"
cd "$root"

sources=(
  rtl/nsk_pkg.sv
  rtl/lib/nsk_tmr_reg.sv
  rtl/if/nsk_cfg_if.sv
  rtl/if/nsk_stat_if.sv
  rtl/if/nsk_phase_if.sv
  rtl/if/nsk_eq_if.sv
  rtl/if/nsk_time_if.sv
  rtl/if/nsk_inband_if.sv
  rtl/units/nsk_regs_count.sv
  rtl/units/nsk_regs_upset.sv
  rtl/units/nsk_regs_port.sv
  rtl/units/nsk_regs_dom.sv
  rtl/units/nsk_regs_glb_pkg.sv
  rtl/units/nsk_regs_glb_settings.sv
  rtl/units/nsk_regs_glb.sv
  rtl/units/nsk_regs.sv
  rtl/chk/nsk_upset_pkg.sv
  rtl/chk/nsk_tmr_reg_chk.sv
  rtl/chk/nsk_regs_chk.sv
  dv/unit/regs/nsk_regs_tb.sv
)

passed=0
failed=0

# Both builds, one after the other. MULTIDRIVEN is the force of one voted
# copy by the upset injection of nsk_tmr_reg_chk.
for build in large small; do
  dir=$out/$build
  defines=()
  [ "$build" = small ] && defines=(+define+NSK_SMALL_BUILD)
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-MULTIDRIVEN -j 0 -Mdir "$dir" \
      --output-split 3000 --output-groups 16 --x-assign unique --x-initial unique \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module nsk_regs_tb "${defines[@]}" "${sources[@]}" >"$dir/build.log" 2>&1; then
    cat "$dir/build.log"
    echo "FAIL $build build"
    failed=$((failed + 1))
    continue
  fi
  echo "[$build] initial-state seed: 1"
  "$dir/Vnsk_regs_tb" +verilator+rand+reset+2 +verilator+seed+1 >"$dir/run.log" 2>&1
  grep -E '^(PASS|FAIL|ERROR|INFO)|Assertion|%Error' "$dir/run.log"
  summary=$(grep '^SUMMARY' "$dir/run.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "FAIL $build run ended without a summary"
    failed=$((failed + 1))
    continue
  fi
  read -r _ _ p f <<< "$summary"
  passed=$((passed + p))
  failed=$((failed + f))

  # A failed assertion counts even when every test passed
  if grep -q 'Assertion failed' "$dir/run.log"; then
    echo "FAIL $build assertions"
    failed=$((failed + 1))
  fi
done

echo "regs: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
