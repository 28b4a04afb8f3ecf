#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the DDMTD unit testbench
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../../.."
out=${BUILD_DIR:-build}/unit_ddmtd
mkdir -p "$out"

sources=(
  rtl/nsk_pkg.sv
  rtl/lib/nsk_sync_bit.sv
  rtl/lib/nsk_sync_handshake.sv
  rtl/if/nsk_cfg_if.sv
  rtl/if/nsk_phase_if.sv
  rtl/units/nsk_ddmtd_det.sv
  rtl/units/nsk_ddmtd_avg.sv
  rtl/units/nsk_ddmtd.sv
  rtl/chk/nsk_ddmtd_chk.sv
  dv/unit/ddmtd/nsk_ddmtd_tb.sv
)

if ! verilator --binary --timing --assert --timescale 1ps/1fs -Wno-fatal -j 0 -Mdir "$out" \
     --output-split 3000 --output-groups 16 -MAKEFLAGS OPT_FAST=-O1 --x-assign unique --x-initial unique \
     --top-module nsk_ddmtd_tb "${sources[@]}" >"$out/build.log" 2>&1; then
  cat "$out/build.log"
  echo "ddmtd: 0 passed, 1 failed"
  exit 1
fi

# Verilator's own closing lines start with "- " and are kept out of the log
echo "initial-state seed: 1" >"$out/run.log"
"$out/Vnsk_ddmtd_tb" +verilator+rand+reset+2 +verilator+seed+1 >"$out/raw.log" 2>&1
status=$?
grep -v '^- ' "$out/raw.log" >>"$out/run.log"
cat "$out/run.log"
if [ "$status" -ne 0 ] || ! grep -q '^ddmtd: [0-9]* passed, 0 failed' "$out/run.log"; then
  grep -q '^ddmtd: ' "$out/run.log" || echo "ddmtd: 0 passed, 1 failed"
  exit 1
fi
