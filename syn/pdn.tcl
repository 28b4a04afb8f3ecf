# =============================================================================
# pdn.tcl : power grid of the core and the SRAM macros
# =============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# =============================================================================
# SRAM macros
# =============================================================================

add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# The macro supplies are Metal4 straps, VDD! over the periphery and VDDARRAY!
# over the array. Metal5 pairs every 18 um put a VDD stripe over both regions
# of every macro used here, in either orientation.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -cells {RM_IHPSG13_.*} \
  -halo {2 2}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {18.0} -offset {3.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
