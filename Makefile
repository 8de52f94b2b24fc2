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

.PHONY: all lint test test-long elab synth synth-unit pnr gates model-test units sinr sinr-full mutants mutants-find clean formal mutants-eqy \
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

# Output SINR of the top level against a float64 MVDR of the signal-free snapshot rows: a fixed
# subset in CI, all 200 scenarios outside it
SINR_COUNT ?= 24

sinr:
	$(PYTHON) dv/sinr/run_sinr.py --sim "$(SIM_RUN)" --build $(BUILD)/sinr --count $(SINR_COUNT) --jobs $(JOBS)

sinr-full:
	$(PYTHON) dv/sinr/run_sinr.py --sim "$(SIM_RUN)" --build $(BUILD)/sinr-full --jobs $(JOBS)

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

# Whole design, unit by unit: each top-level unit is synthesized on its own at the build's sizes,
# the top level around them with the units as black boxes, and the stitched netlist is timed whole
SYNTH_SIZE ?= N_ELEM=16 N_BEAM=4 N_TAP=3 N_MAST=64
SYNTH_JOBS ?= 2
SYNTH_THREADS ?= 2
SYNTH_DIR = $(BUILD)/synth
# Largest first, so that the longest runs start first
SYNTH_UNITS = lsbf_correlator lsbf_spreader lsbf_combiner lsbf_solver lsbf_coef_bank lsbf_geometry \
	lsbf_ingest lsbf_coef_gen lsbf_sequencer lsbf_rotator lsbf_tracker lsbf_handover lsbf_timebase \
	lsbf_beam_out lsbf_beam_state lsbf_train_manual lsbf_axil_slave lsbf_regs lsbf_regs_adapt \
	lsbf_regs_nav lsbf_regs_ho
space = $(empty) $(empty)
comma = ,
RTL_SOURCES = $(filter-out +incdir+%,$(shell cat $(RTL_LIST))) $(wildcard rtl/*.vh)

synth:
	$(MAKE) -j$(SYNTH_JOBS) $(SYNTH_DIR)/timing.log
	$(SYNTH_SUMMARY) $(SYNTH_DIR)

$(SYNTH_DIR)/%/done: $(RTL_SOURCES) syn/lsbf.sdc syn/lsbf_unit.sdc
	mkdir -p $(@D)
	@echo "synth: $* at $(SYNTH_SIZE)"
	SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH_RUN) $* $(RTL_LIST) syn/lsbf_unit.sdc $(@D) $(SYNTH_SIZE) > $(@D)/synth.log 2>&1
	touch $@

$(SYNTH_DIR)/lsbf_top/done: $(RTL_SOURCES) syn/lsbf.sdc syn/lsbf_synth.sdc
	mkdir -p $(@D)
	@echo "synth: top level at $(SYNTH_SIZE), units as black boxes"
	SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH_RUN) lsbf_top $(RTL_LIST) syn/lsbf_synth.sdc $(@D) $(SYNTH_SIZE) $(SYNTH_UNITS) > $(@D)/synth.log 2>&1
	touch $@

$(SYNTH_DIR)/timing.log: $(foreach unit,$(SYNTH_UNITS) lsbf_top,$(SYNTH_DIR)/$(unit)/done)
	@echo "synth: timing the stitched netlist"
	SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH_TIME) lsbf_top syn/lsbf_synth.sdc $(SYNTH_DIR) $(SYNTH_DIR)/lsbf_top/lsbf_top.v \
	  $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/$(unit)/$(unit).v) > $@.part 2>&1
	mv $@.part $@

# One unit on its own at its default parameters, for example UNIT=lsbf_correlator
UNIT ?= lsbf_timebase

synth-unit:
	mkdir -p $(BUILD)/synth-$(UNIT)
	$(SYNTH_RUN) $(UNIT) $(RTL_LIST) syn/lsbf_unit.sdc $(BUILD)/synth-$(UNIT) 2>&1 | tee $(BUILD)/synth-$(UNIT)/synth.log
	$(SYNTH_SUMMARY) --unit $(BUILD)/synth-$(UNIT)/synth.log

# Layout of each top-level unit on its own, and of the beam NCO that the top level places once per
# beam, outside CI: those under about 40,000 cells at the default sizes, the larger ones at a
# reduced size. Each is synthesized, placed and routed at both corners, reported and proved equal
# to its RTL. The reset buffers and the selections between units in the top level itself are timed
# only in the stitched synthesis.
PNR_DIR = $(BUILD)/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 2
PNR_DEFAULT = lsbf_timebase lsbf_handover lsbf_beam_out lsbf_beam_state lsbf_train_manual \
	lsbf_axil_slave lsbf_regs_ho lsbf_regs_nav lsbf_regs_adapt lsbf_regs lsbf_tracker lsbf_rotator \
	lsbf_sequencer lsbf_nco
PNR_REDUCED = lsbf_coef_bank lsbf_ingest lsbf_combiner lsbf_spreader lsbf_coef_gen lsbf_geometry \
	lsbf_correlator lsbf_solver
PNR_REDUCED_SIZE ?= N_ELEM=4 N_BEAM=1 N_TAP=1 N_MAST=16
PNR_UNITS ?= $(PNR_DEFAULT) $(PNR_REDUCED)
pnr_size = $(if $(filter $(1),$(PNR_REDUCED)),$(PNR_REDUCED_SIZE),$(SYNTH_SIZE))

pnr:
	-$(MAKE) -k -j$(PNR_JOBS) $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/equiv.log)
	$(PYTHON) syn/pnr_summary.py $(PNR_DIR) $(foreach unit,$(PNR_UNITS),$(unit):$(subst $(space),$(comma),$(call pnr_size,$(unit))))

# Keep each unit's steps, so that a later call only redoes what changed
.PRECIOUS: $(PNR_DIR)/%/synth/done $(PNR_DIR)/%/layout.done $(PNR_DIR)/%/report.log

$(PNR_DIR)/%/synth/done: $(RTL_SOURCES) syn/lsbf_pnr.sdc syn/lsbf_unit.sdc
	rm -rf $(@D)
	mkdir -p $(@D)
	@echo "pnr: synthesizing $* at $(call pnr_size,$*)"
	SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=$(@D)/stages $(SYNTH_RUN) $* $(RTL_LIST) syn/lsbf_unit.sdc $(@D) \
	  $(call pnr_size,$*) > $(@D)/synth.log 2>&1
	touch $@

$(PNR_DIR)/%/layout.done: $(PNR_DIR)/%/synth/done syn/config.mk syn/lsbf_pnr.sdc
	rm -rf $(PNR_DIR)/$*/flow
	mkdir -p $(PNR_DIR)/$*/flow
	@echo "pnr: placing and routing $*"
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
	  NUM_CORES=$(PNR_CORES) PNR_TOP=$* PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$*.v) \
	  PNR_MACROS="$$(grep -o '^ *fake[a-z0-9_]* ' $(PNR_DIR)/$*/synth/$*.v | sort -u | xargs)" \
	  finish > $(PNR_DIR)/$*/layout.log 2>&1
	touch $@

$(PNR_DIR)/%/report.log: $(PNR_DIR)/%/layout.done syn/pnr_report.tcl
	@echo "pnr: reporting $*"
	PNR_TOP=$* PNR_RESULTS=$(abspath $(PNR_DIR)/$*/flow/results/asap7/$*/base) PNR_OUT=$(abspath $(PNR_DIR)/$*) \
	  PNR_MACROS="$$(grep -o '^ *fake[a-z0-9_]* ' $(PNR_DIR)/$*/synth/$*.v | sort -u | xargs)" \
	  $(PNR_REPORT) syn/pnr_report.tcl > $@.part 2>&1
	mv $@.part $@

$(PNR_DIR)/%/equiv.log: $(PNR_DIR)/%/report.log
	@echo "pnr: proving $* equal to its RTL"
	$(EQUIV_RUN) --top $* --rtl $(RTL_LIST) --netlist $(PNR_DIR)/$*/$*.v --stages $(PNR_DIR)/$*/synth/stages \
	  --out $(PNR_DIR)/$*/equiv --threads $(PNR_CORES) $(call pnr_size,$*) > $@.part 2>&1; \
	  status=$$?; mv $@.part $@; exit $$status

# Gate-level simulation of the synthesized top level at a reduced size, outside CI: one listed
# top-level test with the reference model's check, then reset from unknown state. The kit's cell
# models run without their timing. The netlist gets the build's sizes as parameters, only so that
# the testbench's parameter overrides find them.
GATES_SIZE ?= N_ELEM=4 N_BEAM=1 N_TAP=1 N_MAST=16
GATES_TEST ?= ctl_regs:118
GATES_DIR = $(BUILD)/gates
# The RAM macros' models; the library cells that the RTL places come with the kit's cell models
GATES_MACROS = $(filter-out %_ASAP7_75t_R.v,$(shell cat $(MACRO_LIST)))
GATES_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gates: $(GATES_DIR)/synth/done
	awk -v sizes="$(GATES_SIZE)" '{ print } !done && /\);$$/ { count = split(sizes, items, " "); \
	  for (i = 1; i <= count; i++) { split(items[i], pair, "="); print "  parameter " pair[1] " = " pair[2] ";" } \
	  done = 1 }' $(GATES_DIR)/synth/lsbf_top.v > $(GATES_DIR)/lsbf_top.v
	printf '%s\n' +incdir+rtl $(GATES_DIR)/lsbf_top.v $(GATES_CELLS) $(GATES_MACROS) > $(GATES_DIR)/gates.f
	{ echo +define+LSBF_NETLIST; grep -v sva.f $(TB_LIST); } > $(GATES_DIR)/tb.f
	$(PYTHON) dv/run_tests.py --jobs 1 --build $(GATES_DIR)/tests --sim "$(SIM_RUN) $(SIM_GATES)" --rinit "" \
	  --rtl $(GATES_DIR)/gates.f --tb $(GATES_DIR)/tb.f $(GATES_TEST)
	@echo "gates: reset from unknown state"
	$(SIM_RUN) $(SIM_GATES) -f $(GATES_DIR)/gates.f dv/gates/tb_lsbf_reset_x.sv --top tb_lsbf_reset_x \
	  $(foreach item,$(GATES_SIZE),-G $(item)) > $(GATES_DIR)/reset_x.log 2>&1; status=$$?; \
	  grep '^reset_x' $(GATES_DIR)/reset_x.log; exit $$status
	@echo "gates: passed"

$(GATES_DIR)/synth/done: $(RTL_SOURCES) syn/lsbf.sdc syn/lsbf_synth.sdc
	rm -rf $(@D)
	mkdir -p $(@D)
	@echo "gates: synthesizing lsbf_top at $(GATES_SIZE)"
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_STAGES=$(@D)/stages $(SYNTH_RUN) lsbf_top $(RTL_LIST) syn/lsbf_synth.sdc $(@D) \
	  $(GATES_SIZE) > $(@D)/synth.log 2>&1
	touch $@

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
	  --unit-rinit "$(call rinit_of,{module})" $(if $(MUTANTS),--only $(MUTANTS))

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
