PNR_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_SYN_DIR)config.mk

export SDC_FILE = $(abspath $(PNR_SYN_DIR)pnr.sdc)

# core and die of the unit, sized by pnr_scope.py from its synthesis statistics, its macros and its pins
ifeq ($(wildcard $(PNR_FLOORPLANS)/$(DESIGN_NAME).mk),)
$(error no floorplan for $(DESIGN_NAME) in PNR_FLOORPLANS ($(PNR_FLOORPLANS)))
endif
include $(PNR_FLOORPLANS)/$(DESIGN_NAME).mk
export CORE_UTILIZATION =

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
