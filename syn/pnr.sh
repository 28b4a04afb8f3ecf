#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ORFS place and route with sign-off checks
# =============================================================================
set -euo pipefail

build=${1:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
work=${NSK_FLOW_DIR:-/tmp/nsk_flow}/pnr_$build
config=$root/syn/config_$build.mk

# yosys-abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
export NUM_CORES=${NUM_CORES:-$(nproc)}

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
[ -f "$config" ] || { echo "pnr: no configuration for build '$build'"; exit 1; }

# =============================================================================
# Source snapshot
# =============================================================================

# Make synthesizes again when an RTL file changes during the hours of a run,
# so the run works on a copy of rtl/ and syn/ taken when it starts.
if [ -z "${NSK_SNAPSHOT:-}" ]; then
  rm -rf "$work/src"
  mkdir -p "$work/src"
  tar -C "$root" -cf - rtl syn | tar -C "$work/src" -xf -
  NSK_SNAPSHOT=1 exec "$work/src/syn/pnr.sh" "$@"
fi

mkdir -p "$work"
cd "$work"
rm -rf results logs reports objects
flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" "$@"
}

results=$work/results/ihp-sg13g2/nsk_$build/base
reports=$work/reports/ihp-sg13g2/nsk_$build/base
logs=$work/logs/ihp-sg13g2/nsk_$build/base

# =============================================================================
# Synthesis
# =============================================================================

flow synth > synth.log 2>&1 || { tail -40 synth.log; echo "pnr $build: synthesis failed"; exit 1; }

stat=$reports/synth_stat.txt
cells=$(awk '/ cells$/ {print $1; exit}' "$stat" 2>/dev/null || true)
[ -n "$cells" ] || { echo "pnr $build: report section missing: cell count"; exit 1; }
macros=$(awk '/RM_IHPSG13_/ {n += $1} END {print n + 0}' "$stat")
buffers=$(awk '/ sg13g2_buf_[0-9]+$/ {n += $1} END {print n + 0}' "$stat")
std_cells=$((cells - macros))
logic_cells=$((std_cells - buffers))
echo "pnr $build: $std_cells standard cells ($logic_cells without ABC buffers) and $macros SRAM macros"

# =============================================================================
# Layout
# =============================================================================

if ! flow finish > flow.log 2>&1; then
  last=$(ls -t "$logs"/*.log | head -1)
  tail -40 flow.log
  echo "pnr $build: layout stopped in $(basename "$last" .log)"
  exit 1
fi

# =============================================================================
# Sign-off figures
# =============================================================================

libs() {
  flow --no-print-directory print-"$1" | sed -n "s/^$1: //p"
}
slow_libs=$(libs SLOW_LIB_FILES)
fast_libs=$(libs FAST_LIB_FILES)

"$root/syn/pnr_signoff.sh" "$work" "nsk_$build" "$slow_libs" "$fast_libs" || exit 1

# Crossing insertion against the samplers, judged by pnr_report.sh
NSK_FLOW_DIR=${NSK_FLOW_DIR:-/tmp/nsk_flow} "$root/syn/clock_insertion.sh" "$build" \
  "$results/6_final.odb" "$results/6_final.spef" > insertion.log 2>&1 || true

# =============================================================================
# Sign-off figures and pass criteria
# =============================================================================

status=0
"$root/syn/pnr_report.sh" "$build" "$work" | tee "$work/summary.txt" || status=1

# Reset from unknown state on the routed netlist
NSK_FLOW_DIR=${NSK_FLOW_DIR:-/tmp/nsk_flow} "$root/syn/gate_sim.sh" "$build" "$results/6_final.v" || status=1
exit $status
