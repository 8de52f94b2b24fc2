# Tool commands behind the project's make targets

# Simulator: compile and run a testbench in one step
SIM_RUN ?= poppy sim --stop-after-errors 100
# Compile only, to find out whether a changed copy of the RTL builds
SIM_BUILD ?= poppy sim --lint-only
# Random start state of the design's registers, SEED substituted by the runner
SIM_RINIT ?= --two-state=random:{seed} --two-state-module lsbf_top
# The same for a unit bench, MODULE substituted by the make target
SIM_RINIT_UNIT ?= --two-state=random:{seed} --two-state-module MODULE

# Structural checks: latches, loops, undriven and multiply driven nets
# RAM macros and the library cells that the RTL places are black boxes, declared by their models
ELAB_RUN = gatesyn lint --top lsbf_top --rules chip --no-latches $(foreach macro,$(MACROS),--blackbox $(macro))

# Synthesis script and command
SYNTH_RUN = gatesyn tools/synth.tcl
# Timing of the top level stitched from the unit netlists
SYNTH_TIME = gatesyn tools/synth_time.tcl

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
SYNTH_SUMMARY = python3 tools/synth_summary.py

# Place and route: the stock flow with the router in place of OpenROAD, and the sign-off report
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile OPENROAD_EXE=/usr/local/bin/laypnr
PNR_REPORT = laypnr -exit
# Equivalence of a routed netlist with its RTL
EQUIV_RUN = python3 tools/equiv.py
# A synthesized netlist in the simulator: cell models without their timing
SIM_GATES = -nospecify
