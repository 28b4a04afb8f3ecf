#!/usr/bin/env bash
# =============================================================================
# time_buffered.sh : setup timing of a synthesized netlist after buffering
# =============================================================================
set -euo pipefail

tool=time
build=${1:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
max_fanout=${NSK_MAX_FANOUT:-16}

# A quarter of the core period, the setup slack every core path must keep
# before placement
core_margin=3.1

source "$root/syn/flow_env.sh"

# The layout run's netlist when one exists, the synthesis run's otherwise
synth_netlist "${2:-}"
flow_work "time_$build"
flow_libs

# =============================================================================
# Buffer and time
# =============================================================================

# ABC buffer chains are removed as the floorplan step does. Fanout repair on
# its own splits few nets of an unplaced design, so the gain-based buffering
# of the resizer is used as well. Wires are not placed, so the slack is that
# of cells and fanout alone.
cat > time.tcl <<TCL
$liberty_tcl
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

# Core path groups
proc register_group {pin} {
  set name [get_full_name \$pin]
  regsub {/[^/]*\$} \$name {} name
  regsub {\\\$_.*\$} \$name {} name
  regsub -all {\[[0-9]+\]} \$name {} name
  return \$name
}
proc is_port {pin} {
  if {[catch {set inst [\$pin instance]}]} { return 1 }
  return [expr {[\$inst liberty_cell] eq "NULL"}]
}
set core [get_clocks clk_core]
set ends [find_timing_paths -path_delay max -corner slow -from \$core -to \$core \\
  -group_path_count 50000 -endpoint_path_count 1 -slack_max [expr {$core_margin + 4.0}]]
set groups {}
foreach path_end \$ends {
  set start [get_property \$path_end startpoint]
  set end [get_property \$path_end endpoint]
  if {[is_port \$start] || [is_port \$end]} { continue }
  set key [register_group \$end]
  if {[dict exists \$groups \$key]} { continue }
  set depth -1
  foreach point [get_property \$path_end points] {
    if {[get_property [get_property \$point pin] direction] eq "output"} { incr depth }
  }
  dict set groups \$key [list [get_property \$path_end slack] \$depth [register_group \$start]]
}
set under 0
set shown 0
foreach key [dict keys \$groups] {
  lassign [dict get \$groups \$key] slack depth start
  if {\$slack < $core_margin} { incr under }
  if {\$shown < 10} {
    puts [format "core group %7.3f ns %4d cells %s <- %s" \$slack \$depth \$key \$start]
    incr shown
  }
}
puts "core groups under $core_margin ns slow: \$under"
TCL
openroad -no_init -no_splash -exit time.tcl > time.log 2>&1 || { tail -20 time.log; echo "time $build: timing failed"; exit 1; }

for corner in slow fast; do
  grep -q "^worst setup slack $corner: -\?[0-9]" time.log || { echo "time $build: no slack for the $corner corner"; exit 1; }
done
grep -E '^(worst|tns|core group)' time.log
grep -q "^core groups under " time.log || { echo "time $build: report section missing: core path groups"; exit 1; }
under=$(sed -n "s/^core groups under .* slow: //p" time.log)
echo "time $build: $under core path groups under $core_margin ns, paths in $work/time.log"
[ "$under" = 0 ]
