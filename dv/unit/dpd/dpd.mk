BUILD ?= build
VERILATOR ?= verilator

DPD_UNIT_BUILD = $(BUILD)/dpd_unit
DPD_UNIT_BRANCHES := 12 3 1
DPD_UNIT_BINARIES = $(foreach n,$(DPD_UNIT_BRANCHES),$(DPD_UNIT_BUILD)/b$(n)/dpd_unit_tb)
DPD_UNIT_FILELIST ?= rtl/dpd/crb_dpd.f
DPD_UNIT_SOURCES := rtl/pkg/crb_pkg.sv rtl/pkg/crb_adapt_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard $(dir $(DPD_UNIT_FILELIST))*.sv) \
	$(DPD_UNIT_FILELIST) \
	dv/unit/dpd/crb_dpd_unit_top.sv dv/unit/dpd/dpd_unit_tb.cpp dv/model/crb_model_dpd.cpp \
	dv/model/crb_model_dpd.h dv/model/crb_model_stream.h $(RAM_DEPS)

.PHONY: dpd-unit dpd-unit-build

dpd-unit-build: $(DPD_UNIT_BINARIES)

$(DPD_UNIT_BUILD)/b%/dpd_unit_tb: $(DPD_UNIT_SOURCES)
	rm -f $@
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_dpd_unit_top,$(@D)))
	$(VERILATOR) --cc --exe --build -j $(or $(JOBS),2) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --top-module crb_dpd_unit_top -GNUM_BRANCHES=$* --Mdir $(@D) -o dpd_unit_tb \
	  -CFLAGS "-std=c++17 -DNUM_BRANCHES=$* -I$(abspath dv/model)" \
	  rtl/pkg/crb_pkg.sv rtl/pkg/crb_adapt_pkg.sv $(wildcard rtl/common/*.sv) -F $(DPD_UNIT_FILELIST) $(RAM_VFLAGS) \
	  dv/unit/dpd/crb_dpd_unit_top.sv $(abspath dv/unit/dpd/dpd_unit_tb.cpp) \
	  $(abspath dv/model/crb_model_dpd.cpp) $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP))

# a build that fails leaves its binary missing, which the runner reports as a failure
dpd-unit:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory dpd-unit-build
	python3 dv/unit/dpd/run_unit.py --jobs $(or $(JOBS),2) $(if $(RESULT_FILE),--result-file $(RESULT_FILE)) $(DPD_UNIT_BINARIES)

# the unit benches again with CRB_ASAP7_MACROS and the macro models, in a build folder of their own
.PHONY: dpd-unit-macros

dpd-unit-macros:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) dpd-unit DPD_UNIT_BUILD=$(BUILD)/dpd_unit_macros RAM_VFLAGS="$(MACRO_VFLAGS)"
