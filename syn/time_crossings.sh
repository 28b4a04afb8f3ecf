#!/usr/bin/env bash
# =============================================================================
# time_crossings.sh : hold paths grouped by launch and capture clock
# =============================================================================
set -euo pipefail

tool=crossings
build=${1:-reduced}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
source "$root/syn/flow_env.sh"

synth_netlist "${2:-}"
flow_work "crossings_$build"
flow_libs

# With NSK_NO_CROSSING_RULES=1 the receive crossing, helper clock and wrapper
# sections are left out of the SDC, so that every path between two clocks
# is listed with the register group it ends in.
sdc=${NSK_SDC:-$root/syn/nsk.sdc}
bare=${NSK_NO_CROSSING_RULES:-0}
if [ "$bare" = 1 ]; then
  awk '/^# Receive crossings/ {skip = 1} /^# Resets/ {skip = 0} !skip' "$sdc" > bare.sdc
  grep -q "^create_clock" bare.sdc || { echo "crossings $build: no clock in the reduced SDC"; exit 1; }
  sdc=$work/bare.sdc
fi

# A database after clock tree synthesis is timed with its clock trees and
# placement parasitics
clocks=
if [ "${NSK_PROPAGATED:-0}" = 1 ]; then
  clocks="set_propagated_clock [all_clocks]
source $FLOW_HOME/platforms/ihp-sg13g2/setRC.tcl
estimate_parasitics -placement"
fi

# =============================================================================
# Groups
# =============================================================================

cat > crossings.tcl <<TCL
$liberty_tcl
read_db $odb
read_sdc $sdc
$clocks

proc is_macro {pin} {
  if {[catch {set inst [\$pin instance]}]} { return 0 }
  set cell [\$inst liberty_cell]
  if {\$cell eq "NULL"} { return 0 }
  return [string match RM_IHPSG13* [\$cell name]]
}
proc is_port {pin} {
  if {[catch {set inst [\$pin instance]}]} { return 1 }
  return [expr {[\$inst liberty_cell] eq "NULL"}]
}
proc register_group {pin} {
  set name [get_full_name \$pin]
  regsub {/[^/]*\$} \$name {} name
  regsub {\\\$_.*\$} \$name {} name
  regsub -all {\[[0-9]+\]} \$name {} name
  return \$name
}

# Hold endpoints of each clock pair at both corners, those below zero and
# those below the repair margin, how many of each have a macro at either
# end, and how many of those below zero start at an input pin
set margin 0.2
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    set pair "[get_property \$launch name] -> [get_property \$capture name]"
    set count 0
    set figures {}
    set groups {}
    foreach corner {slow fast} {
      set ends [find_timing_paths -path_delay min -corner \$corner -from \$launch -to \$capture \\
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 1e6]
      set slack 1e30
      set macros 0
      set negative {0 0}
      set under {0 0}
      set from_port 0
      foreach path_end \$ends {
        set path_slack [get_property \$path_end slack]
        set slack [expr {min(\$slack, \$path_slack)}]
        set start [get_property \$path_end startpoint]
        set end [get_property \$path_end endpoint]
        set macro [expr {[is_macro \$start] || [is_macro \$end]}]
        incr macros \$macro
        if {\$path_slack < 0} {
          lset negative \$macro [expr {[lindex \$negative \$macro] + 1}]
          incr from_port [is_port \$start]
        }
        if {\$path_slack < \$margin} { lset under \$macro [expr {[lindex \$under \$macro] + 1}] }
        if {\$corner ne "fast"} { continue }
        incr count
        dict incr groups [register_group \$end]
      }
      lappend figures \$slack \$macros {*}\$negative {*}\$under \$from_port
    }
    if {\$count == 0} { continue }
    lassign \$figures slow macros_slow neg_slow neg_slow_macro under_slow under_slow_macro port_slow \\
      fast macros_fast neg_fast neg_fast_macro under_fast under_fast_macro port_fast
    puts [format "pair %-28s endpoints %6d hold slow %8.3f fast %8.3f macro %5d" \\
      \$pair \$count \$slow \$fast \$macros_fast]
    puts [format "  below 0 slow %5d + %4d macro, fast %5d + %4d macro; below %.1f slow %5d + %4d macro, fast %5d + %4d macro" \\
      \$neg_slow \$neg_slow_macro \$neg_fast \$neg_fast_macro \$margin \\
      \$under_slow \$under_slow_macro \$under_fast \$under_fast_macro]
    puts [format "  below 0 from an input pin slow %5d, fast %5d" \$port_slow \$port_fast]
    if {[get_property \$launch name] ne [get_property \$capture name]} {
      dict for {group number} \$groups {
        puts [format "  into %-70s %5d" \$group \$number]
      }
    }
  }
}
puts "crossings done"
TCL
openroad -no_init -no_splash -exit crossings.tcl > crossings.log 2>&1 || { tail -20 crossings.log; echo "crossings $build: timing failed"; exit 1; }
grep -q "^crossings done" crossings.log || { echo "crossings $build: report incomplete"; exit 1; }
grep -E '^(pair|  below|  into)' crossings.log
