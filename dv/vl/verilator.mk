# Verilator benches, tests and coverage

VL_BUILD ?= $(BUILD)/vl
VL_JOBS ?= 4
VL_OPT ?= -O0
VL_RINIT = +verilator+rand+reset+2

.PHONY: verilate vl-test vl-coverage vl-past-repro

# Build one bench per test area and parameter set of the lists
verilate:
	$(PYTHON) dv/vl/verilate.py --build $(VL_BUILD)/bench --jobs $(VL_JOBS) --opt=$(VL_OPT)

# Run the lists on the built benches with assertions on, through the same log check
vl-test: verilate
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(VL_BUILD)/tests \
	  --verilated $(VL_BUILD)/bench --rinit "$(VL_RINIT)" $(TESTS)

# Merge the coverage of every run and print line and branch totals
vl-coverage:
	$(PYTHON) dv/vl/coverage.py --tests $(VL_BUILD)/tests --out $(VL_BUILD)/coverage

# Reduced case of the $past fault behind two checker failures, fails while Verilator has it
vl-past-repro:
	mkdir -p $(VL_BUILD)
	verilator --binary --timing --assert -Wno-fatal -j $(VL_JOBS) --top-module past_generate \
	  --Mdir $(VL_BUILD)/past_generate dv/vl/past_generate.sv
	$(VL_BUILD)/past_generate/Vpast_generate
