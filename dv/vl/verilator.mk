# Verilator benches, tests and coverage

VL_BUILD ?= $(BUILD)/vl
VL_JOBS ?= 4
VL_PARALLEL ?= 2
VL_OPT ?= -O1
VL_RINIT = +verilator+rand+reset+2

.PHONY: coverage verilate vl-test vl-coverage vl-units vl-all vl-past-repro vl-nba-repro vl-signed-repro

# Line and branch coverage of the RTL and the cover points, on the tests of dv/vl/coverage.list.
# Fails below 90% of the lines or branches, on a cover point not hit, a failed build or test.
coverage:
	mkdir -p $(BUILD); set -o pipefail; $(PYTHON) dv/vl/coverage_run.py --build $(BUILD)/coverage --jobs $(JOBS) \
	  --build-jobs $(JOBS) --parallel $(VL_PARALLEL) --opt=$(VL_OPT) | tee $(BUILD)/coverage.log

# Build one bench per parameter set of the lists, each holding every test
verilate:
	$(PYTHON) dv/vl/verilate.py --build $(VL_BUILD)/bench --jobs $(VL_JOBS) --parallel $(VL_PARALLEL) \
	  --opt=$(VL_OPT)

# Run the lists on the built benches with assertions on, through the same log check
vl-test: verilate
	set -o pipefail; $(PYTHON) dv/run_tests.py --jobs $(VL_JOBS) --build $(VL_BUILD)/tests \
	  --verilated $(VL_BUILD)/bench --rinit "$(VL_RINIT)" $(TESTS) | tee $(VL_BUILD)/tests.log

# Merge the coverage of the passed tests and print line and branch totals of the design
vl-coverage:
	$(PYTHON) dv/vl/coverage.py --tests $(VL_BUILD)/tests --passed $(VL_BUILD)/tests.log \
	  --out $(VL_BUILD)/coverage

# Every case of the generator and solver benches, at each size of their lists
vl-units:
	mkdir -p $(VL_BUILD); set -o pipefail; $(PYTHON) dv/vl/coverage_run.py --build $(VL_BUILD)/units \
	  --select dv/vl/units.list --every-case --jobs $(VL_PARALLEL) --build-jobs $(VL_JOBS) \
	  --parallel $(VL_PARALLEL) --opt=$(VL_OPT) | tee $(VL_BUILD)/units.log

# Whole run: build, every test, then coverage of the passed ones even when a test failed
vl-all:
	status=0; $(MAKE) vl-test || status=1; $(MAKE) vl-coverage || status=1; $(MAKE) vl-units || status=1; \
	  exit $$status

# Reduced case of the $past fault, fails while Verilator has it
vl-past-repro:
	mkdir -p $(VL_BUILD)
	verilator --binary --timing --assert -Wno-fatal -j $(VL_JOBS) --top-module past_generate \
	  --Mdir $(VL_BUILD)/past_generate dv/vl/past_generate.sv
	$(VL_BUILD)/past_generate/Vpast_generate +verilator+error+limit+100

# Reduced case of the nonblocking assignment order fault that the register master works around
vl-nba-repro:
	mkdir -p $(VL_BUILD)
	verilator --binary --timing --assert -Wno-fatal -j $(VL_JOBS) --top-module nba_resume \
	  --Mdir $(VL_BUILD)/nba_resume dv/vl/nba_resume.sv
	$(VL_BUILD)/nba_resume/Vnba_resume

# Reduced case of the signed part select that prints with the bits above it, fails while Verilator has it
vl-signed-repro:
	mkdir -p $(VL_BUILD)
	verilator --binary --timing --assert -Wno-fatal -j $(VL_JOBS) --top-module signed_display \
	  --Mdir $(VL_BUILD)/signed_display dv/vl/signed_display.sv
	$(VL_BUILD)/signed_display/Vsigned_display +verilator+error+limit+100
