# =============================================================================
# time_resets.tcl : time the reset paths once they are buffered
# =============================================================================

unset_path_exceptions -from [get_ports {rst_core_n rst_helper_n}]
