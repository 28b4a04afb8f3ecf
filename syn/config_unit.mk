# =============================================================================
# config_unit.mk : ORFS configuration of one unit of the small build
# =============================================================================

NSK_SYN_DIR                   := $(dir $(lastword $(MAKEFILE_LIST)))
export NSK_ROOT               ?= $(abspath $(NSK_SYN_DIR)/..)
export NSK_SRAM               ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# =============================================================================
# Design
# =============================================================================

# pnr_units.sh cuts each unit out of the netlist of the small build and
# sets these from it: the module name, a short name for the work folder, the
# unit netlist, the die edge, the pin placement options and the hold margin.
NSK_UNIT                      ?= $(error NSK_UNIT is not set)
NSK_UNIT_MODULE               ?= $(error NSK_UNIT_MODULE is not set)
NSK_UNIT_NETLIST              ?= $(error NSK_UNIT_NETLIST is not set)
NSK_UNIT_EDGE                 ?= $(error NSK_UNIT_EDGE is not set)
NSK_UNIT_PINS_ARGS            ?=
NSK_UNIT_HOLD_MARGIN          ?= 0.2

export DESIGN_NAME             = $(NSK_UNIT_MODULE)
export DESIGN_NICKNAME         = nsk_unit_$(NSK_UNIT)
export PLATFORM                = ihp-sg13g2

export SYNTH_NETLIST_FILES     = $(NSK_UNIT_NETLIST)
export VERILOG_FILES           = $(NSK_UNIT_NETLIST)
export SDC_FILE                = $(NSK_ROOT)/syn/nsk.sdc

# =============================================================================
# SRAM macros
# =============================================================================

NSK_MACROS                     = RM_IHPSG13_1P_64x64_c2_bm_bist \
                                 RM_IHPSG13_1P_1024x32_c2_bm_bist \
                                 RM_IHPSG13_2P_512x32_c2_bm_bist \
                                 RM_IHPSG13_2P_256x32_c2_bm_bist \
                                 RM_IHPSG13_2P_256x16_c2_bm_bist

export ADDITIONAL_LEFS         = $(foreach m,$(NSK_MACROS),$(NSK_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS          = $(foreach m,$(NSK_MACROS),$(NSK_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS    = $(foreach m,$(NSK_MACROS),$(NSK_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS     = $(foreach m,$(NSK_MACROS),$(NSK_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS    = $(foreach m,$(NSK_MACROS),$(NSK_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)

# =============================================================================
# Floorplan and power
# =============================================================================

# A square die, its edge from the cell area and the pin count of the unit
export DIE_AREA                = 0 0 $(NSK_UNIT_EDGE) $(NSK_UNIT_EDGE)
export CORE_AREA               = 20 20 $(shell echo $$(($(NSK_UNIT_EDGE) - 20))) $(shell echo $$(($(NSK_UNIT_EDGE) - 20)))
export MACRO_PLACE_HALO        = 20 20
export MACRO_PLACEMENT_TCL     = $(NSK_ROOT)/syn/macro_place.tcl
export PDN_TCL                 = $(NSK_ROOT)/syn/pdn.tcl
export MAKE_TRACKS             = $(NSK_ROOT)/syn/make_tracks.tcl
export FASTROUTE_TCL           = $(NSK_ROOT)/syn/fastroute.tcl
export PLACE_DENSITY           = 0.45
export PLACE_PINS_ARGS         = $(NSK_UNIT_PINS_ARGS)

export REMOVE_ABC_BUFFERS      = 1

# =============================================================================
# Timing
# =============================================================================

export CORNERS                 = slow fast
export HOLD_SLACK_MARGIN       = $(NSK_UNIT_HOLD_MARGIN)
export SETUP_SLACK_MARGIN      = 0.1
