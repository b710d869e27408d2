PNR_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_SYN_DIR)config.mk

export SDC_FILE = $(abspath $(PNR_SYN_DIR)pnr.sdc)

# low enough that the tallest macro (fakeram7_256x32, 42 um) and its halo fit the smallest unit
export CORE_UTILIZATION = 15
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.5

# every unit in scope has over 400 ps of setup slack before placement, and at 15 % utilization routing
# sees no congestion, so the timing- and routability-driven passes of global placement only cost run time
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# pins one track apart, because crb_adapt_seq has more pins (3,223) than two-track spacing fits on the
# perimeter of its core at this utilization (2,588)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair hold past zero, because the repair sees estimated parasitics and routing took up to 11 ps off
# the hold slack of input to macro pin paths at BC
export HOLD_SLACK_MARGIN = 25
export SETUP_SLACK_MARGIN = 0
