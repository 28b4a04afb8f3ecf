# =============================================================================
# check_port_delays.tcl : count ports without a min or max delay
# =============================================================================

# OpenSTA has no query for port delays, so the constraints are written out
# and read back. A line without -min or -max sets both.
write_sdc -no_timestamp port_delays.sdc
set delays [dict create]
set sdc [open port_delays.sdc]
while {[gets $sdc line] >= 0} {
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{(.*)\}\]$} $line -> kind port]} {
    continue
  }
  set kinds {}
  if {[string match "* -min *" $line]} { lappend kinds min }
  if {[string match "* -max *" $line]} { lappend kinds max }
  if {$kinds eq {}} { set kinds {min max} }
  foreach k $kinds { dict set delays $port $k 1 }
}
close $sdc

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

set ports 0
# Supply pins of a block have no timing
set block [ord::get_db_block]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  set bterm [$block findBTerm $name]
  if {$bterm ne "NULL" && [$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  foreach k {min max} {
    if {![dict exists $delays $name $k]} {
      puts "no $k delay: $name"
      incr ports
    }
  }
}
puts "ports without delay: $ports"
