#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the package test
# =============================================================================
set -euo pipefail
out=${BUILD_DIR:-build}/unit_pkg
mkdir -p "$out"
verilator --binary --timing -Wno-fatal -Wall --assert -j 0 -Mdir "$out" --x-assign unique --x-initial unique \
  --top-module nsk_pkg_tb rtl/nsk_pkg.sv dv/unit/pkg/nsk_pkg_tb.sv >"$out/build.log" 2>&1 \
  || { cat "$out/build.log"; exit 1; }
echo "initial-state seed: 1" | tee "$out/run.log"
"$out/Vnsk_pkg_tb" +verilator+rand+reset+2 +verilator+seed+1 | tee -a "$out/run.log"
grep -q '^PASS nsk_pkg_tb' "$out/run.log"
