#!/usr/bin/env bash
# =============================================================================
# time_buffered.sh : setup timing of a synthesized netlist after buffering
# =============================================================================
set -euo pipefail

build=${1:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
config=$root/syn/config_$build.mk
max_fanout=${NSK_MAX_FANOUT:-16}

export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
[ -f "$config" ] || { echo "time: no configuration for build '$build'"; exit 1; }

# The layout run's netlist when one exists, the synthesis run's otherwise
odb=${2:-}
if [ -z "$odb" ]; then
  for candidate in "$flow_dir/$build/results/ihp-sg13g2/nsk_$build/base/1_synth.odb" \
    "$flow_dir/pnr_$build/results/ihp-sg13g2/nsk_$build/base/1_synth.odb"; do
    if [ -f "$candidate" ]; then
      odb=$candidate
      break
    fi
  done
fi
[ -n "$odb" ] && [ -f "$odb" ] || { echo "time $build: no synthesized netlist"; exit 1; }

work=$flow_dir/time_$build
mkdir -p "$work"
cd "$work"

libs() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" --no-print-directory \
    print-"$1" | sed -n "s/^$1: //p"
}
slow_libs=$(libs SLOW_LIB_FILES)
fast_libs=$(libs FAST_LIB_FILES)

# =============================================================================
# Buffer and time
# =============================================================================

# ABC buffer chains are removed as the floorplan step does. Fanout repair on
# its own splits few nets of an unplaced design, so the gain-based buffering
# of the resizer is used as well. Wires are not placed, so the slack is that
# of cells and fanout alone.
cat > time.tcl <<TCL
define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }
read_db $odb
read_sdc $root/syn/nsk.sdc
remove_buffers
set_max_fanout $max_fanout [current_design]
repair_design -pre_placement -buffer_gain 4.0
foreach corner {slow fast} {
  set slack [sta::worst_slack_scene [sta::find_scene \$corner] max]
  puts [format "worst setup slack %s: %.3f ns" \$corner [expr {\$slack * 1e9}]]
}
report_tns -digits 3
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} -digits 3
TCL
openroad -no_init -no_splash -exit time.tcl > time.log 2>&1 || { tail -20 time.log; echo "time $build: timing failed"; exit 1; }

for corner in slow fast; do
  grep -q "^worst setup slack $corner: -\?[0-9]" time.log || { echo "time $build: no slack for the $corner corner"; exit 1; }
done
grep -E '^(worst|tns)' time.log
echo "time $build: paths in $work/time.log"
