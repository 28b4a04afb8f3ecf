# =============================================================================
# clock_insertion.tcl : insertion at the DDMTD samplers and receive crossings
# =============================================================================

foreach lib $::env(NSK_LIBS) {
  read_liberty $lib
}
read_db $::env(NSK_ODB)
read_sdc $::env(NSK_SDC)
set_propagated_clock [all_clocks]

# Routed parasitics when the database has them, placement estimates otherwise
if {$::env(NSK_SPEF) ne ""} {
  read_spef $::env(NSK_SPEF)
} else {
  source $::env(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
  estimate_parasitics -placement
}
report_worst_slack -max

set half_period [expr {$core_period / 2}]

# =============================================================================
# Arrivals
# =============================================================================

# Rising arrival at a pin from the clock's own edge, less the edge time. A
# falling-edge capture flop is reached from the falling source edge, and a
# sampler's data pin carries arrivals of other clocks too, so the arrival is
# read from the edge list of the pin.
proc clock_rise {pin clock} {
  global half_period
  sta::redirect_string_begin
  report_arrival -digits 4 $pin
  set text [sta::redirect_string_end]
  foreach {edge offset} [list "^" 0.0 "v" $half_period] {
    foreach line [split $text "\n"] {
      if {[string first "($clock $edge) r " $line] == 0
          && [regexp { r [^ ]+:([^ ]+)} $line -> arrival] && $arrival ne "---"} {
        return [expr {$arrival - $offset}]
      }
    }
  }
  error "insertion: no rising arrival of $clock at [get_full_name $pin]"
}

# Flops only, because the tie cell of a flop carries the flop's name
proc flops {pattern} {
  set names {}
  foreach cell [get_cells -hierarchical -quiet $pattern] {
    set name [get_full_name $cell]
    if {[llength [get_pins -quiet $name/D]] == 1} {
      lappend names $name
    }
  }
  return $names
}

proc sampler {pattern} {
  set names [flops $pattern]
  if {[llength $names] != 1} {
    error "insertion: [llength $names] samplers match $pattern"
  }
  set name [lindex $names 0]
  return [list [get_pins $name/D] [get_pins $name/CLK]]
}

# =============================================================================
# Core sampler
# =============================================================================

lassign [sampler {*u_core_det?u_sync?stage[0]$_*}] data_pin helper_pin
set core_data [clock_rise $data_pin clk_core]
set core_helper [clock_rise $helper_pin clk_helper]
puts [format "sampler clk_core data %.3f helper %.3f" $core_data $core_helper]

# The sampled clock of each lane detector is found from its data pin
set lanes {}
foreach name [flops {*u_det?u_sync?stage[0]$_*}] {
  set sampled {}
  foreach clock [get_property [get_pins $name/D] clock_domains] {
    if {[get_name $clock] ne "clk_helper"} {
      lappend sampled [get_name $clock]
    }
  }
  if {[llength $sampled] != 1} {
    error "insertion: sampler $name sees clocks {$sampled}"
  }
  dict set lanes $sampled $name
}

# =============================================================================
# Lanes
# =============================================================================

# The sampler term is the phase that the samplers add to a lane's measured
# phase, and the crossing term the core insertion at the capture flops less
# the receive insertion at the launch flops. Their difference is the phase
# that the crossing sees beyond the measured one, which the crossing budget
# of nsk.sdc leaves to DDMTD_OFFSET.
foreach clock [get_clocks {up_rx_clk dn_rx_clk_*}] {
  set lane [get_name $clock]
  if {![dict exists $lanes $lane]} {
    error "insertion: no DDMTD sampler for $lane"
  }
  set name [dict get $lanes $lane]
  set data_pin [get_pins $name/D]
  set helper_pin [get_pins $name/CLK]
  set lane_data [clock_rise $data_pin $lane]
  set lane_helper [clock_rise $helper_pin clk_helper]
  set term [expr {($core_data - $core_helper) - ($lane_data - $lane_helper)}]

  # Pin names first, because the path ends do not outlive the arrival queries
  set starts {}
  set ends {}
  foreach path_end [find_timing_paths -path_delay max -from $clock -to [get_clocks clk_core] \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 1e6] {
    lappend starts [get_full_name [get_property $path_end startpoint]]
    lappend ends [get_full_name [get_property $path_end endpoint_clock_pin]]
  }
  if {[llength $ends] == 0} {
    error "insertion: no crossing path from $lane"
  }
  set launch {}
  foreach pin [lsort -unique $starts] {
    lappend launch [clock_rise [get_pins $pin] $lane]
  }
  set capture {}
  foreach pin [lsort -unique $ends] {
    lappend capture [clock_rise [get_pins $pin] clk_core]
  }
  set launch [lsort -real $launch]
  set capture [lsort -real $capture]
  set cross_min [expr {[lindex $capture 0] - [lindex $launch end]}]
  set cross_max [expr {[lindex $capture end] - [lindex $launch 0]}]

  puts [format "lane %-12s sampler data %.3f helper %.3f launch %.3f to %.3f (%d) capture %.3f to %.3f (%d)" \
    $lane $lane_data $lane_helper [lindex $launch 0] [lindex $launch end] [llength $launch] \
    [lindex $capture 0] [lindex $capture end] [llength $capture]]
  puts [format "lane %-12s sampler term %+.3f crossing term %+.3f to %+.3f difference %+.3f to %+.3f" \
    $lane $term $cross_min $cross_max [expr {$cross_min - $term}] [expr {$cross_max - $term}]]
}
puts [format "core period %.4f ns, insertion bound %.3f ns" $core_period $insertion_skew]
puts "insertion done"
