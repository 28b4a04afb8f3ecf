# =============================================================================
# time_resets.tcl : report the reset input paths before clock tree synthesis
# =============================================================================

# nsk.sdc times the reset paths throughout, because each pin drives only the
# first registers of its reset tree. The worst paths from the pins are written
# to the clock tree log so that a run shows they are timed.
report_checks -path_delay max -from [get_ports {rst_core_n rst_helper_n}] -group_path_count 2 -digits 3
