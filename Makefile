# Landshut-BF make targets

PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD ?= build

include tools/tools.mk

RTL_LIST = rtl/lsbf.f
SIM_LIST = dv/sim.f
MACRO_LIST = dv/macros/macros.f
MACROS = $(basename $(notdir $(shell cat $(MACRO_LIST))))
TB_LIST = dv/tb.f

# Builds checked by lint: default, smallest and largest of the sweep
LINT_default = -GN_ELEM=16 -GN_BEAM=4 -GN_TAP=3 -GN_MAST=64
LINT_small = -GN_ELEM=4 -GN_BEAM=1 -GN_TAP=1 -GN_MAST=16
LINT_large = -GN_ELEM=32 -GN_BEAM=4 -GN_TAP=5 -GN_MAST=256
LINT_BUILDS = default small large

.PHONY: all lint test test-long elab synth synth-unit model-test units sinr sinr-full mutants mutants-find clean formal mutants-eqy \
	$(addprefix lint-,$(LINT_BUILDS))

all: lint test elab

lint: $(addprefix lint-,$(LINT_BUILDS))
	@echo "lint: passed"

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@echo "lint: verilator $* build"
	@verilator --lint-only -Wall -Irtl -f $(SIM_LIST) --top-module lsbf_top $(LINT_$*)
	@echo "lint: slang $* build"
	@slang -q --top lsbf_top -f $(SIM_LIST) $(LINT_$*)

model-test:
	$(PYTHON) -m pytest -q dv/model

rinit_of = $(subst MODULE,$(1),$(SIM_RINIT_UNIT))

# Unit testbenches of the hardest units, every case in one pool
units:
	$(PYTHON) dv/units.py --jobs $(JOBS) --build $(BUILD)/units --sim "$(SIM_RUN)" \
	  --rinit "$(call rinit_of,{module})"

# Output SINR against a float64 MVDR: a fixed subset in CI, all 200 scenarios outside it
SINR_COUNT ?= 24

sinr:
	$(PYTHON) dv/solver/scenarios.py --sim "$(SIM_RUN)" --build $(BUILD)/sinr --count $(SINR_COUNT) --jobs $(JOBS)

sinr-full:
	$(PYTHON) dv/solver/scenarios.py --sim "$(SIM_RUN)" --build $(BUILD)/sinr-full

# The model's tests, the unit benches, the SINR subset and the top-level tests share one pool
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/tests \
	  --sim "$(SIM_RUN)" --rinit "$(SIM_RINIT)" --rtl $(SIM_LIST) --tb $(TB_LIST) \
	  --model --units --unit-rinit "$(call rinit_of,{module})" --sinr $(SINR_COUNT) $(TESTS)

# Long runs outside CI: the largest builds and the residual frequency over 5 ms, an hour or two
# each on a loaded machine
LONG_WALL_S ?= 10800

test-long:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/long --lists "dv/tests/long/*.list" \
	  --wall-limit $(LONG_WALL_S) \
	  --sim "$(SIM_RUN)" --rinit "$(SIM_RINIT)" --rtl $(SIM_LIST) --tb $(TB_LIST) $(TESTS)

elab:
	$(ELAB_RUN) -f $(RTL_LIST) -f $(MACRO_LIST)
	@echo "elab: passed"

synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) lsbf_top $(RTL_LIST) syn/lsbf_synth.sdc $(BUILD)/synth 2>&1 | tee $(BUILD)/synth/synth.log
	$(SYNTH_SUMMARY) $(BUILD)/synth/synth.log

# One unit on its own at its default parameters, for example UNIT=lsbf_correlator
UNIT ?= lsbf_timebase

synth-unit:
	mkdir -p $(BUILD)/synth-$(UNIT)
	$(SYNTH_RUN) $(UNIT) $(RTL_LIST) syn/lsbf_unit.sdc $(BUILD)/synth-$(UNIT) 2>&1 | tee $(BUILD)/synth-$(UNIT)/synth.log
	$(SYNTH_SUMMARY) $(BUILD)/synth-$(UNIT)/synth.log

# Quick tests tried in order on each deliberate fault until one fails
MUTANT_TESTS ?= rx_latency rx_swap_timed ctl_timed ctl_shadow ctl_regs ctl_rst_rx rx_skew rx_interferer rx_random ctl_tsload ctl_same_ts rx_sweep adapt_train tx_random nav_mast_pass adapt_regs nav_handover adapt_resteer adapt_skip adapt_slots tx_timed nav_records

# A row without a verdict tries every unit bench case that compiles its file, then the quick
# tests. MUTANTS="m33 m44" tries only those rows and leaves the table as it is.
mutants-find:
	$(PYTHON) dv/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants-find \
	  --sim "$(SIM_RUN)" --sim-build "$(SIM_BUILD)" --rinit "$(SIM_RINIT)" \
	  --unit-rinit "$(call rinit_of,{module})" --tests $(MUTANT_TESTS) $(if $(MUTANTS),--only $(MUTANTS),--update)

# Every row again: a caught row by its test, an equivalent row by its proof, a gone line still gone
mutants:
	$(PYTHON) dv/mutants.py check --jobs $(JOBS) --build $(BUILD)/mutants \
	  --sim "$(SIM_RUN)" --sim-build "$(SIM_BUILD)" --rinit "$(SIM_RINIT)" \
	  --unit-rinit "$(call rinit_of,{module})"

# Equivalence proofs of the rows named, one after another
EQY_MUTANTS ?= m16 m31 m36

mutants-eqy:
	$(PYTHON) dv/mutants.py prove --build $(BUILD)/mutants-eqy --proof-jobs $(JOBS) $(EQY_MUTANTS)

# Every proof job of dv/formal, each complete within its wall-clock limit
formal:
	$(PYTHON) dv/formal/run_formal.py --jobs $(JOBS) --build $(BUILD)/formal

clean:
	rm -rf $(BUILD)

# Verilator benches, coverage and the reduced Verilator faults
include dv/vl/verilator.mk
