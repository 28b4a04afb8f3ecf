#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the reference model self-test
# =============================================================================
set -euo pipefail
out=${BUILD_DIR:-build}/ref_selftest
mkdir -p "$out"
verilator --binary --timing --assert -Wall -Wno-fatal -j 0 -Mdir "$out" +incdir+dv/ref \
  --top-module nsk_ref_selftest dv/ref/nsk_ref_pkg.sv dv/ref/nsk_ref_selftest.sv >"$out/build.log" 2>&1 \
  || { cat "$out/build.log"; exit 1; }
"$out/Vnsk_ref_selftest" | tee "$out/run.log"
grep -q '^PASS nsk_ref_selftest' "$out/run.log"
