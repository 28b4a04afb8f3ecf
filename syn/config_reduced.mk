# =============================================================================
# config_reduced.mk : small build cut to three ports for layout
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))config_small.mk

# =============================================================================
# Design
# =============================================================================

export DESIGN_NICKNAME         = nsk_reduced

# Four domains are kept because nsk_regs sizes its reply pool from the domain
# count of the small build.
export VERILOG_TOP_PARAMS      = NUM_PORTS 3 NUM_DOMAINS 4

# =============================================================================
# Floorplan
# =============================================================================

# About 0.86 mm2 of logic, so the core stays near the 0.55 placement density
# once the macros and their halos are taken out
export DIE_AREA                = 0 0 1700 1700
export CORE_AREA               = 20 20 1680 1680
