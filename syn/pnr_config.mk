PNR_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_SYN_DIR)config.mk

export SDC_FILE = $(abspath $(PNR_SYN_DIR)pnr.sdc)

# top routing layer, child blocks, core and die of the run, from pnr_scope.py
ifeq ($(wildcard $(PNR_LAYOUTS)/runs/$(DESIGN_NAME).mk),)
$(error no layout run $(DESIGN_NAME) in PNR_LAYOUTS ($(PNR_LAYOUTS)))
endif
include $(PNR_LAYOUTS)/runs/$(DESIGN_NAME).mk
export CORE_UTILIZATION =

# stripes up to the top routing layer, whose stripes are the power pins of the layout
export PDN_TCL = $(abspath $(PNR_SYN_DIR)pnr_pdn.tcl)

# each child block as a hard macro from the abstract of its own run
PNR_ABSTRACT = $(PNR_LAYOUTS)/$(1)/results/$(PLATFORM)/$(1)/base/$(1)$(2)
export ADDITIONAL_LEFS += $(foreach block,$(PNR_BLOCKS),$(call PNR_ABSTRACT,$(block),.lef))
export WC_LIB_FILES += $(foreach block,$(PNR_BLOCKS),$(call PNR_ABSTRACT,$(block),_WC.lib))
export BC_LIB_FILES += $(foreach block,$(PNR_BLOCKS),$(call PNR_ABSTRACT,$(block),_BC.lib))
export ADDITIONAL_GDS += $(foreach block,$(PNR_BLOCKS),$(PNR_LAYOUTS)/$(block)/results/$(PLATFORM)/$(block)/base/6_final.gds)

# above the utilization of every unit after timing repair, which adds about a tenth to the cell area
export PLACE_DENSITY = 0.62

# Routability-driven placement spreads congested bins in the dense cores, and timing-driven placement keeps
# short the long paths that failed setup in the sparse cores of the earlier rule (crb_stats, crb_regs_adapt).
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1

# repair hold past zero, because the repair sees estimated parasitics and routing took up to 11 ps off
# the hold slack of input to macro pin paths at BC
export HOLD_SLACK_MARGIN = 25
export SETUP_SLACK_MARGIN = 0
