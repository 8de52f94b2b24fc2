# Landshut-BF layout of one unit in ASAP7
# PNR_TOP, PNR_NETLIST and PNR_MACROS come from the make target

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))lsbf_pnr.sdc

# Both corners, timed and repaired together
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the wrappers that the netlist uses
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 50

# The register block has more ports than the edge of a die at that density
# can place, so its die is sized by the pins instead of the cells
ifeq ($(PNR_TOP),lsbf_regs)
export CORE_UTILIZATION = 14
endif

# The manual window timer and the AXI4-Lite slave are small units behind many
# inputs, whose hold repair needs more buffers than the flow's share of the
# cells, and the slave passes read data straight from input to output
ifneq ($(filter $(PNR_TOP),lsbf_train_manual lsbf_axil_slave),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))lsbf_hold.tcl
endif

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.65

# Repair hold at the fast corner with a little room
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
