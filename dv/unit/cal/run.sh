#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the calibration unit testbench
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../../.."
out=${BUILD_DIR:-build}/unit_cal
mkdir -p "$out"

sources=(
  rtl/nsk_pkg.sv
  rtl/lib/nsk_sync_bit.sv
  rtl/lib/nsk_sync_handshake.sv
  rtl/lib/nsk_tmr_reg.sv
  rtl/if/nsk_cfg_if.sv
  rtl/if/nsk_stat_if.sv
  rtl/if/nsk_phase_if.sv
  rtl/if/nsk_dn_rx_if.sv
  rtl/if/nsk_time_if.sv
  rtl/if/nsk_member_if.sv
  rtl/if/nsk_echo_if.sv
  rtl/if/nsk_eq_if.sv
  rtl/units/nsk_ddmtd_det.sv
  rtl/units/nsk_ddmtd_avg.sv
  rtl/units/nsk_ddmtd.sv
  rtl/units/nsk_cal_pkg.sv
  rtl/units/nsk_cal_echo.sv
  rtl/units/nsk_cal_settings.sv
  rtl/units/nsk_cal_ports.sv
  rtl/units/nsk_cal.sv
  rtl/chk/nsk_ddmtd_chk.sv
  rtl/chk/nsk_cal_chk.sv
  rtl/chk/nsk_upset_pkg.sv
  rtl/chk/nsk_tmr_reg_chk.sv
  dv/unit/cal/nsk_cal_tb.sv
)

if ! verilator --binary --timing --assert --timescale 1ps/1fs -Wno-fatal -j 0 -Mdir "$out" \
     --output-split 3000 --output-groups 16 -MAKEFLAGS OPT_FAST=-O1 --x-assign unique --x-initial unique \
     --top-module nsk_cal_tb "${sources[@]}" >"$out/build.log" 2>&1; then
  cat "$out/build.log"
  echo "cal: 0 passed, 1 failed"
  exit 1
fi

# Verilator's own closing lines start with "- " and are kept out of the log.
echo "initial-state seed: 1" >"$out/run.log"
"$out/Vnsk_cal_tb" +verilator+rand+reset+2 +verilator+seed+1 >"$out/raw.log" 2>&1
status=$?
grep -v '^- ' "$out/raw.log" >>"$out/run.log"
cat "$out/run.log"
if [ "$status" -ne 0 ] || ! grep -q '^cal: [0-9]* passed, 0 failed' "$out/run.log"; then
  grep -q '^cal: ' "$out/run.log" || echo "cal: 0 passed, 1 failed"
  exit 1
fi
