# =============================================================================
# Makefile : lint, tests, elaboration and flows of the hub
# =============================================================================

BUILD_DIR ?= $(CURDIR)/build
BUILDS    := large small
export BUILD_DIR

.PHONY: all lint test elab cal_spread latency latency_large model synth pnr pnr_reduced coverage formal mutants clean

all: lint test elab

# =============================================================================
# Lint: Verilator -Wall and slang on each shipped build
# =============================================================================

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/nsk_$*.f --top-module nsk_top
	slang -Werror --top nsk_top -f rtl/nsk_$*.f

# =============================================================================
# Tests: self-checking unit and top-level tests
# =============================================================================

test:
	dv/run_tests.sh

# =============================================================================
# Initial state: top-level tests on further initial-state seeds, outside CI
# =============================================================================

.PHONY: init_seeds

INIT_SEEDS ?= 101 102 103 104 105

init_seeds:
	INIT_SEEDS="$(INIT_SEEDS)" dv/run_tests.sh

# =============================================================================
# Flood sweep: reply latency rise per uplink length, outside CI
# =============================================================================

.PHONY: flood_sweep flood_staging top_sc_large fair_large

flood_sweep:
	dv/tests/top_sc/flood_sweep.sh

# The same at 100 m with the parent's staging at its longest, small build
flood_staging:
	dv/tests/top_sc/flood_staging.sh

# Reply shares of the large build over the whole 20,000-frame window. CI runs
# the same test over 5,000 frames.
fair_large:
	dv/tb/run.sh --large top_fair 1

# Slow-control top-level test on the large build
top_sc_large:
	dv/tb/run.sh --large top_sc 1

# =============================================================================
# Elaboration: latches, loops, undriven and multiply driven nets
# =============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	syn/elab.sh $*

# =============================================================================
# Outside CI
# =============================================================================

model:
	model/run_models.sh

cal_spread:
	dv/tb/run.sh top_cal_spread 1 | grep -E '^(cal_spread_ps|top_cal_spread:)'

# Every relock at a new random phase of the far end
latency:
	dv/tb/run.sh top_latency 1 +relocks=200 +watchdog=100000000 +new_phase=1

# Eight runs of 25 relocks on seeds 1 to 8, LATENCY_JOBS at a time, which
# add up to 200 upstream relocks and 200 relocks of every downstream port
LATENCY_JOBS ?= 2

latency_large:
	dv/tests/top/latency_runs.sh --large 8 25 $(LATENCY_JOBS) +new_phase=1

synth:
	syn/synth.sh large

pnr:
	syn/pnr_units.sh

pnr_reduced:
	syn/pnr.sh reduced

# Smoke test on the netlist of syn/synth.sh small
.PHONY: gate_top

gate_top:
	syn/gate_top.sh small

coverage:
	dv/coverage.sh

formal:
	formal/run_formal.sh

mutants:
	dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)
