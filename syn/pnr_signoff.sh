#!/usr/bin/env bash
# =============================================================================
# pnr_signoff.sh : sign-off timing and routing figures of a layout
# =============================================================================
set -euo pipefail

work=$1
nickname=$2
slow_libs=$3
fast_libs=$4
root=$(cd "$(dirname "$0")/.." && pwd)
results=$work/results/ihp-sg13g2/$nickname/base

# The reset paths of the hub are reported from its pins, which a unit lacks
resets=""
if [ "${nickname#nsk_unit_}" = "$nickname" ]; then
  resets="source $root/syn/time_resets.tcl"
fi

cd "$work"
cat > signoff.tcl <<TCL
define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }
read_db $results/6_final.odb
read_sdc $root/syn/nsk.sdc
$resets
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
source $root/syn/check_port_delays.tcl
report_checks -path_delay min_max -group_path_count 3 -digits 3
TCL
openroad -no_init -no_splash -exit signoff.tcl > signoff.log 2>&1 || {
  tail -20 signoff.log
  echo "pnr_signoff $nickname: sign-off timing failed"
  exit 1
}
