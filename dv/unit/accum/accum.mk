BUILD ?= build
VERILATOR ?= verilator

ACCUM_UNIT_BUILD = $(BUILD)/accum_unit
ACCUM_UNIT_BINARY = $(ACCUM_UNIT_BUILD)/accum_unit_tb
ACCUM_UNIT_FILELIST ?= rtl/adapt/accum/crb_accum.f
ACCUM_UNIT_SOURCES := rtl/pkg/crb_pkg.sv rtl/pkg/crb_adapt_pkg.sv $(wildcard rtl/common/*.sv) \
	$(wildcard $(dir $(ACCUM_UNIT_FILELIST))*.sv) $(ACCUM_UNIT_FILELIST) \
	$(wildcard dv/unit/accum/*.sv dv/unit/accum/*.cpp dv/unit/accum/*.h) \
	dv/model/crb_model_accum.cpp dv/model/crb_model_accum.h dv/model/crb_float_adapt.cpp \
	dv/model/crb_float_adapt.h dv/model/crb_model_stream.h $(RAM_DEPS)

.PHONY: accum-unit accum-unit-build

accum-unit-build: $(ACCUM_UNIT_BINARY)

$(ACCUM_UNIT_BINARY): $(ACCUM_UNIT_SOURCES)
	rm -f $@
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_accum_unit_top,$(@D)))
	$(VERILATOR) --cc --exe --build -j $(or $(JOBS),2) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --top-module crb_accum_unit_top --Mdir $(@D) -o accum_unit_tb \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath dv/unit/accum)" \
	  rtl/pkg/crb_pkg.sv rtl/pkg/crb_adapt_pkg.sv $(wildcard rtl/common/*.sv) -F $(ACCUM_UNIT_FILELIST) $(RAM_VFLAGS) \
	  dv/unit/accum/crb_accum_unit_top.sv $(abspath dv/unit/accum/accum_unit_tb.cpp) \
	  $(abspath dv/model/crb_model_accum.cpp) $(abspath dv/model/crb_float_adapt.cpp) $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP))

# a build that fails leaves its binary missing, which the runner reports as a failure
accum-unit:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory accum-unit-build
	python3 dv/unit/dpd/run_unit.py --suite accum-unit --jobs $(or $(JOBS),2) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE)) $(ACCUM_UNIT_BINARY)

# the unit bench again with CRB_ASAP7_MACROS and the macro models, in a build folder of its own
.PHONY: accum-unit-macros

accum-unit-macros:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) accum-unit ACCUM_UNIT_BUILD=$(BUILD)/accum_unit_macros RAM_VFLAGS="$(MACRO_VFLAGS)"
