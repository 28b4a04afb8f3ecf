# =============================================================================
# nsk.sdc : clocks, port delays and clock crossings of the hub
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

set core_period   12.5
set helper_period 12.5523

# The hub has one receive clock per lane. A unit laid out on its own
# (pnr_units.sh) has rx_clk, one bit per lane in nsk_ddmtd, and clk_helper
# only where it uses them.
set hub [expr {[llength [get_ports -quiet up_rx_clk]] > 0}]

create_clock -name clk_core -period $core_period [get_ports clk_core]
if {[llength [get_ports -quiet clk_helper]] > 0} {
  create_clock -name clk_helper -period $helper_period [get_ports clk_helper]
}
if {$hub} {
  set port_count [llength [get_ports {dn_rx_clk[*]}]]
  set word_width [expr {[llength [get_ports {dn_rx_word[*]}]] / $port_count}]
  create_clock -name up_rx_clk -period $core_period [get_ports up_rx_clk]
  for {set p 0} {$p < $port_count} {incr p} {
    create_clock -name dn_rx_clk_$p -period $core_period [get_ports "dn_rx_clk\[$p\]"]
  }
} else {
  # A bus pattern of a missing port stops get_ports, so the lane clocks are
  # found by name
  foreach port [get_ports -quiet rx_clk*] {
    set name [get_full_name $port]
    if {$name eq "rx_clk"} {
      create_clock -name rx_clk -period $core_period $port
    } elseif {[regexp {^rx_clk\[([0-9]+)\]$} $name -> lane]} {
      create_clock -name rx_clk_$lane -period $core_period $port
    }
  }
}

set setup_uncertainty 0.25
set hold_uncertainty  0.05
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold  $hold_uncertainty  [all_clocks]

# =============================================================================
# Port delays
# =============================================================================

set in_max   3.75
set in_min   0.50
set out_max  3.75
set out_min -0.20

proc apply_delays {clock inputs outputs} {
  global in_max in_min out_max out_min
  if {[llength $inputs] > 0} {
    set_input_delay  -clock $clock -max $in_max  $inputs
    set_input_delay  -clock $clock -min $in_min  $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $out_max $outputs
    set_output_delay -clock $clock -min $out_min $outputs
  }
}

proc port_delays {clock ports} {
  apply_delays $clock [get_ports $ports -filter "direction == input"] \
    [get_ports $ports -filter "direction == output"]
}

if {$hub} {
  # Core domain
  port_delays clk_core {
    rst_core_n PSEL PENABLE PWRITE PADDR[*] PWDATA[*] PSTRB[*] PPROT[*]
    PRDATA[*] PREADY PSLVERR irq
    up_tx_word[*] up_tx_fine[*] dn_tx_word[*] dn_tx_fine[*]
  }

  # Helper domain
  port_delays clk_helper {rst_helper_n}

  # Receive domains
  port_delays up_rx_clk {up_rx_word[*] up_rx_lock up_rx_bitslip}
  for {set p 0} {$p < $port_count} {incr p} {
    set lsb [expr {$p * $word_width}]
    set msb [expr {$lsb + $word_width - 1}]
    set ports [list "dn_rx_lock\[$p\]" "dn_rx_bitslip\[$p\]"]
    for {set b $lsb} {$b <= $msb} {incr b} {
      lappend ports "dn_rx_word\[$b\]"
    }
    port_delays dn_rx_clk_$p $ports
  }
} else {
  # A unit meets the other units at its ports, and every port of a unit
  # belongs to the core domain but for the SerDes side of a receive lane
  # and the helper reset.
  set own {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend own [get_full_name $source]
    }
  }
  foreach port [get_ports -quiet {rx_word* rx_lock rx_bitslip rst_helper_n}] {
    lappend own [get_full_name $port]
  }
  set core_in {}
  set core_out {}
  foreach port [get_ports *] {
    if {[get_full_name $port] in $own} {
      continue
    }
    if {[get_property $port direction] eq "input"} {
      lappend core_in $port
    } else {
      lappend core_out $port
    }
  }
  apply_delays clk_core $core_in $core_out
  if {[llength [get_ports -quiet rx_lock]] > 0} {
    port_delays rx_clk {rx_word[*] rx_lock rx_bitslip}
  }
  if {[llength [get_ports -quiet rst_helper_n]] > 0} {
    port_delays clk_helper rst_helper_n
  }
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs]
set_load 0.02 [all_outputs]

# =============================================================================
# Receive crossings
# =============================================================================

set rx_clocks [get_clocks -quiet {up_rx_clk dn_rx_clk_* rx_clk rx_clk_*}]

# Crossing budget
set keep_margin     [expr {$core_period / 8}]
set phase_error     [expr {3 * $core_period / 256}]
set insertion_skew  0.2
set crossing_budget [expr {$keep_margin - $setup_uncertainty - $phase_error - $insertion_skew}]

# A lane keeps its capture path down to T/8 of averaged phase on either side
# of the capture edge. Out of that margin come the setup uncertainty, 3 codes
# of averaged-phase error (one helper count in each edge time, rounded up)
# and insertion_skew, which leaves +/-0.966 ns from the launch flop's clock
# pin to the capture flop's data pin, setup or hold included.
#
# Clock latency is left out, because the phase is measured at the DDMTD
# samplers and DDMTD_OFFSET refers it to the crossing flops. That holds only
# within insertion_skew, so clock_insertion.sh reports the crossing
# insertion less the sampler insertion of every lane after clock tree
# synthesis, gives the offset that centres it and fails when a lane lies
# further from it.
if {[llength $rx_clocks] > 0} {
  set_max_delay $crossing_budget -ignore_clock_latency -from $rx_clocks -to [get_clocks clk_core]
  set_min_delay [expr {-$crossing_budget}] -ignore_clock_latency -from $rx_clocks -to [get_clocks clk_core]
}

# =============================================================================
# Helper clock
# =============================================================================

# clk_helper runs from its own source at 80 x 239/240 MHz, so it has no phase
# relation to any other clock, and STA finds no common period with clk_core
# (STA-1010) and times its crossings at an arbitrary edge pair. Every path
# between clk_helper and the core or a receive clock passes through
# nsk_sync_bit (the sampled clocks and the handshake request and acknowledge)
# or is the held word of nsk_sync_handshake, so the helper clock is declared
# asynchronous to all the others.
if {[llength [get_clocks -quiet clk_helper]] > 0} {
  set_clock_groups -asynchronous -name helper_async \
    -group [get_clocks clk_helper] \
    -group [get_clocks -quiet {clk_core up_rx_clk dn_rx_clk_* rx_clk rx_clk_*}]
}

# =============================================================================
# Synchronizer wrappers
# =============================================================================

# The patterns follow the register names of the wrappers as Yosys writes them
# (stage, hold_data, dst_data). Only the first stage of nsk_sync_bit, the
# asynchronous reset of nsk_sync_reset and the held word of nsk_sync_handshake
# see an asynchronous launch, and every other crossing stays timed.
# A flat netlist joins the instance path with dots, and a netlist with the
# hierarchy kept names the flop inside its wrapper, behind a slash. An empty
# match stops the run, because the crossings would be timed as
# synchronous paths without any other sign.
set sync_first [get_cells -hierarchical -quiet {*.stage[0]$_SDFF_* */stage[0]$_SDFF_*}]
set sync_reset [get_pins  -hierarchical -quiet {*.stage[*]$_DFF_PN0_/RESET_B */stage[*]$_DFF_PN0_/RESET_B}]
set hold_word  [get_cells -hierarchical -quiet {*.hold_data[*]$_* */hold_data[*]$_*}]
set dst_word   [get_cells -hierarchical -quiet {*.dst_data[*]$_* */dst_data[*]$_*}]

# The hub holds every wrapper. A unit holds those that pnr_units.sh finds
# among its modules and lists in NSK_SYNC_WRAPPERS.
if {$hub} {
  set expected {bit reset handshake}
} else {
  set expected $::env(NSK_SYNC_WRAPPERS)
}
foreach {wrapper name found} [list bit       "first stage of nsk_sync_bit"     $sync_first \
                                   reset     "reset of nsk_sync_reset"         $sync_reset \
                                   handshake "hold_data of nsk_sync_handshake" $hold_word \
                                   handshake "dst_data of nsk_sync_handshake"  $dst_word] {
  if {$wrapper in $expected && [llength $found] == 0} {
    error "nsk.sdc: no $name found in the netlist"
  }
}

if {[llength $sync_first] > 0} {
  set_false_path -to $sync_first
}
if {[llength $sync_reset] > 0} {
  set_false_path -to $sync_reset
}
if {[llength $hold_word] > 0 && [llength $dst_word] > 0} {
  set_false_path -from $hold_word -to $dst_word
}

# =============================================================================
# Resets
# =============================================================================

# No exception. Each reset pin drives only the first registers of its reset
# tree (nsk_reset_reg in nsk_top), and every unit reset is launched by a leaf
# register, so the reset paths are ordinary synchronous paths from the start.
