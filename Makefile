# Landshut-BF make targets

PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD ?= build

include tools/tools.mk

RTL_LIST = rtl/lsbf.f
TB_LIST = dv/tb.f

# Builds checked by lint: default, smallest and largest of the sweep
LINT_BUILDS = \
	N_ELEM=16,N_BEAM=4,N_TAP=3,N_MAST=64 \
	N_ELEM=4,N_BEAM=1,N_TAP=1,N_MAST=16 \
	N_ELEM=32,N_BEAM=4,N_TAP=5,N_MAST=256

.PHONY: all lint test elab synth model-test mutants clean

all: lint test elab

lint:
	@set -e; for build in $(LINT_BUILDS); do \
	  params=$$(echo $$build | tr ',' ' ' | sed 's/\([A-Z_]*=\)/-G\1/g'); \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall -Irtl -f $(RTL_LIST) --top-module lsbf_top $$params; \
	  echo "lint: slang $$build"; \
	  slang -q --top lsbf_top -f $(RTL_LIST) $$params; \
	done
	@echo "lint: passed"

model-test:
	$(PYTHON) -m pytest -q dv/model

test: model-test
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/tests \
	  --sim "$(SIM_RUN)" --rinit "$(SIM_RINIT)" --rtl $(RTL_LIST) --tb $(TB_LIST) $(TESTS)

elab:
	$(ELAB_RUN) -f $(RTL_LIST)
	@echo "elab: passed"

synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) lsbf_top $(RTL_LIST) syn/lsbf_synth.sdc $(BUILD)/synth 2>&1 | tee $(BUILD)/synth/synth.log
	$(SYNTH_SUMMARY) $(BUILD)/synth/synth.log

mutants:
	$(PYTHON) dv/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
