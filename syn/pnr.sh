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

cat > signoff.tcl <<TCL
define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }
read_db $results/6_final.odb
read_sdc $root/syn/nsk.sdc
source $root/syn/time_resets.tcl
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef
foreach corner {slow fast} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene \$corner] \$min_max]
    puts [format "worst %s slack %s: %.3f ns" \$check \$corner [expr {\$slack * 1e9}]]
  }
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[\$net isSpecial] || [\$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] > 1 && [\$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets: \$unrouted"
report_checks -path_delay min_max -group_path_count 3 -digits 3
TCL
openroad -no_init -no_splash -exit signoff.tcl > signoff.log 2>&1 || { tail -20 signoff.log; echo "pnr $build: sign-off timing failed"; exit 1; }

netlist=$results/6_final.v
copies() {
  grep -cE "\\.copy_$1(\\[[0-9]+\\])?\\\$_" "$netlist" || true
}

# The router runs again after antenna repair, and its last count stands
drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$logs/5_2_route.json" | grep -o '[0-9]*$' | tail -1 || true)

summary=$work/summary.txt
{
  echo "build:                      $build"
  echo "standard cells (synthesis): $std_cells"
  echo "without ABC buffers:        $logic_cells"
  echo "SRAM macros:                $macros"
  echo "router DRC violations:      ${drc:-missing}"
  echo "nsk_tmr_reg copies a/b/c:   $(copies a) / $(copies b) / $(copies c)"
  grep -E '^(worst|unrouted)' signoff.log
} > "$summary"
cat "$summary"

# =============================================================================
# Pass criteria
# =============================================================================

status=0
[ "${drc:-x}" = 0 ] || { echo "pnr $build: router DRC violations or report missing"; status=1; }
grep -q '^unrouted nets: 0$' "$summary" || { echo "pnr $build: unrouted nets or report missing"; status=1; }
for corner in slow fast; do
  for check in setup hold; do
    slack=$(sed -n "s/^worst $check slack $corner: \(-\?[0-9.]*\) ns$/\1/p" "$summary")
    if [ -z "$slack" ] || awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
      echo "pnr $build: $check slack at the $corner corner is ${slack:-missing}"
      status=1
    fi
  done
done
if [ "$(copies a)" != "$(copies b)" ] || [ "$(copies a)" != "$(copies c)" ]; then
  echo "pnr $build: triplicated register copies were merged"
  status=1
fi

# Reset from unknown state on the routed netlist
NSK_FLOW_DIR=${NSK_FLOW_DIR:-/tmp/nsk_flow} "$root/syn/gate_sim.sh" "$build" "$netlist" || status=1
exit $status
