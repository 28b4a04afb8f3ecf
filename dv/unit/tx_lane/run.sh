#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the transmit lane testbench
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/unit_tx_lane
mkdir -p "$out"
cd "$root"

sources=(
  rtl/nsk_pkg.sv
  rtl/chk/nsk_upset_pkg.sv
  rtl/lib/nsk_ram_sp.sv
  rtl/lib/nsk_tmr_reg.sv
  rtl/chk/nsk_tmr_reg_chk.sv
  rtl/if/nsk_time_if.sv
  rtl/if/nsk_lane_tx_if.sv
  rtl/if/nsk_step_if.sv
  rtl/units/nsk_tx_series.sv
  rtl/units/nsk_tx_lane.sv
  rtl/chk/nsk_tx_lane_chk.sv
  rtl/chk/nsk_tx_series_chk.sv
  dv/unit/tx_lane/nsk_tx_lane_tb.sv
)

# Downstream-facing and upstream-facing lanes, built in parallel
variants=${TX_LANE_VARIANTS:-0 1}
for uplink in $variants; do
  dir=$out/uplink$uplink
  mkdir -p "$dir"
  ( verilator --binary --timing --assert -Wno-fatal -j 4 --output-split 3000 --output-split-cfuncs 300 --output-groups 16 -MAKEFLAGS OPT_FAST=-O1 --x-assign unique --x-initial unique \
      -Mdir "$dir" --top-module nsk_tx_lane_tb -GUPLINK=$uplink -GSEED=$((7 + uplink)) \
      "${sources[@]}" >"$dir/build.log" 2>&1 && echo ok >"$dir/build.ok" ) &
done
wait

passed=0
failed=0
for uplink in $variants; do
  dir=$out/uplink$uplink
  if [ ! -f "$dir/build.ok" ]; then
    cat "$dir/build.log"
    echo "tx_lane build failed (UPLINK=$uplink)"
    failed=$((failed + 1))
    continue
  fi
  rm -f "$dir/build.ok"
  "$dir/Vnsk_tx_lane_tb" +verilator+rand+reset+2 +verilator+seed+$((11 + uplink)) >"$dir/run.log" 2>&1
  grep -E '^(PASS|FAIL|ERROR)|Assertion|watchdog|frames checked' "$dir/run.log" | sed "s/^/[uplink=$uplink] /"
  line=$(grep -E '^tx_lane: [0-9]+ passed, [0-9]+ failed' "$dir/run.log" | tail -n 1)
  if [ -z "$line" ] || grep -q 'Assertion failed\|%Error' "$dir/run.log"; then
    echo "[uplink=$uplink] testbench did not finish cleanly, see $dir/run.log"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$line" | awk '{print $2}')))
  failed=$((failed + $(echo "$line" | awk '{print $4}')))
done

echo "tx_lane: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
