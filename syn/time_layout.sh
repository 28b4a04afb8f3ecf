#!/usr/bin/env bash
# =============================================================================
# time_layout.sh : sign-off timing of a layout database with nsk.sdc
# =============================================================================
set -euo pipefail

tool=time_layout
build=${1:-reduced}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
source "$root/syn/flow_env.sh"

layout_db "${2:-}" "${3:-}"
flow_work "time_layout_$build"
flow_libs

# Routed parasitics when the database has them, placement estimates otherwise
if [ -n "$spef" ]; then
  parasitics="read_spef $spef"
else
  parasitics="source $FLOW_HOME/platforms/ihp-sg13g2/setRC.tcl
estimate_parasitics -placement"
fi

# =============================================================================
# Slacks
# =============================================================================

# The figures of pnr.sh's sign-off run, and the receive crossing on its own
cat > time_layout.tcl <<TCL
$liberty_tcl
read_db $odb
read_sdc ${NSK_SDC:-$root/syn/nsk.sdc}
source $root/syn/time_resets.tcl
set_propagated_clock [all_clocks]
$parasitics

foreach corner {slow fast} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene \$corner] \$min_max]
    puts [format "worst %s slack %s: %.3f ns" \$check \$corner [expr {\$slack * 1e9}]]
  }
}
report_tns -digits 3

set receive [get_clocks {up_rx_clk dn_rx_clk_*}]
foreach corner {slow fast} {
  foreach {check min_max} {setup max hold min} {
    set worst 1e30
    set negative 0
    set ends [find_timing_paths -path_delay \$min_max -corner \$corner -from \$receive \\
      -to [get_clocks clk_core] -group_path_count 100000 -endpoint_path_count 1 -slack_max 1e6]
    foreach path_end \$ends {
      set slack [get_property \$path_end slack]
      set worst [expr {min(\$worst, \$slack)}]
      if {\$slack < 0} { incr negative }
    }
    puts [format "receive crossing %s %s: %.3f ns, %d of %d endpoints negative" \\
      \$check \$corner \$worst \$negative [llength \$ends]]
  }
}
report_checks -path_delay min_max -group_path_count 3 -digits 3
puts "time_layout done"
TCL
openroad -no_init -no_splash -exit time_layout.tcl > time_layout.log 2>&1 || { tail -20 time_layout.log; echo "time_layout $build: timing failed"; exit 1; }
grep -q "^time_layout done" time_layout.log || { echo "time_layout $build: report incomplete"; exit 1; }
grep -E '^(worst|tns|receive crossing)' time_layout.log
echo "time_layout $build: paths in $work/time_layout.log"
