BUILD ?= build
VERILATOR ?= verilator

BAND_UNIT_BUILD = $(BUILD)/band_unit
BAND_UNIT_LANES := 2 1
BAND_UNIT_BINARIES = $(foreach n,$(BAND_UNIT_LANES),$(BAND_UNIT_BUILD)/l$(n)/band_unit_tb)
BAND_UNIT_RTL := rtl/pkg/crb_pkg.sv rtl/dpd/crb_band_coef_pkg.sv rtl/dpd/crb_band_pkg.sv rtl/dpd/crb_band_rail.sv \
	rtl/dpd/crb_band_split.sv
BAND_UNIT_SOURCES := $(BAND_UNIT_RTL) dv/unit/band/crb_band_unit_top.sv dv/unit/band/band_unit_tb.cpp dv/model/crb_format.h

.PHONY: band-unit band-unit-build

band-unit-build: $(BAND_UNIT_BINARIES)

$(BAND_UNIT_BUILD)/l%/band_unit_tb: $(BAND_UNIT_SOURCES)
	rm -f $@
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_band_unit_top,$(@D)))
	$(VERILATOR) --cc --exe --build -j $(or $(JOBS),2) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --top-module crb_band_unit_top -GNUM_LANES=$* --Mdir $(@D) -o band_unit_tb \
	  -CFLAGS "-std=c++17 -DNUM_LANES=$* -I$(abspath dv/model)" \
	  $(BAND_UNIT_RTL) dv/unit/band/crb_band_unit_top.sv $(abspath dv/unit/band/band_unit_tb.cpp) \
	  $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP))

# a build that fails leaves its binary missing, which the runner reports as a failure; the sweep
# prints the measured rejection into the log
band-unit:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory band-unit-build
	python3 dv/unit/dpd/run_unit.py --suite band-unit --jobs $(or $(JOBS),2) $(if $(RESULT_FILE),--result-file $(RESULT_FILE)) \
	  $(BAND_UNIT_BINARIES)
