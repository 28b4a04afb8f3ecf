# =============================================================================
# unit_netlist.tcl : cut the unit netlists out of the small build
# =============================================================================

# Run as yosys -c with NSK_NETLIST (the small build with its hierarchy
# kept), NSK_LIBS (cell and macro Liberty files), NSK_UNITS (name and
# module pairs) and NSK_UNIT_DIR set.

yosys -import

foreach lib $::env(NSK_LIBS) {
  yosys read_liberty -lib $lib
}
yosys read_verilog -defer $::env(NSK_NETLIST)
yosys hierarchy -top nsk_top
yosys design -save small

foreach {name module} $::env(NSK_UNITS) {
  set top nsk_unit_$name
  yosys design -load small
  yosys hierarchy -top "\\$module"
  yosys rename "\\$module" $top

  # Unread inputs
  # A lane reads its own entries of the arrays that the hub hands to every
  # lane, and the interface of the hub brings the others to its ports. An
  # input that feeds no cell and no wire is not a port of the layout.
  yosys select -set unread $top/i:* $top/i:* %co1 $top/i:* %d %ci1 $top/i:* %i %d
  set count [lindex [tee -q -s result.string select -count @unread] 0]
  if {$count > 0} {
    yosys delete -input @unread
  }
  yosys opt_clean

  yosys tee -q -o $::env(NSK_UNIT_DIR)/$name.stat stat -top $top {*}[
    concat {*}[lmap lib $::env(NSK_LIBS) {list -liberty $lib}]]
  set report [open $::env(NSK_UNIT_DIR)/$name.ports w]
  puts $report "unread inputs removed: $count"
  close $report
  yosys write_verilog -noattr -noexpr $::env(NSK_UNIT_DIR)/$name.v
}
