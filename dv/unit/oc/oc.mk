BUILD ?= build
VERILATOR ?= verilator

OC_UNIT_BUILD = $(BUILD)/oc_unit
OC_UNIT_BINARY = $(OC_UNIT_BUILD)/oc_unit_tb
OC_UNIT_SOURCES := rtl/pkg/crb_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/oc/*.sv) rtl/oc/crb_oc.f \
	rtl/top/crb_dac_port.sv dv/unit/oc/crb_oc_unit_top.sv dv/unit/oc/oc_unit_tb.cpp \
	dv/model/crb_model_oc.cpp dv/model/crb_model_oc.h dv/model/crb_model_dac.cpp dv/model/crb_model_dac.h \
	dv/model/crb_model_stream.h

.PHONY: oc-unit oc-unit-build

oc-unit-build: $(OC_UNIT_BINARY)

$(OC_UNIT_BINARY): $(OC_UNIT_SOURCES)
	rm -f $@
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_oc_unit_top,$(@D)))
	$(VERILATOR) --cc --exe --build -j $(or $(JOBS),2) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --top-module crb_oc_unit_top --Mdir $(@D) -o oc_unit_tb \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model)" \
	  rtl/pkg/crb_pkg.sv $(wildcard rtl/common/*.sv) -F rtl/oc/crb_oc.f rtl/top/crb_dac_port.sv \
	  dv/unit/oc/crb_oc_unit_top.sv $(abspath dv/unit/oc/oc_unit_tb.cpp) \
	  $(abspath dv/model/crb_model_oc.cpp) $(abspath dv/model/crb_model_dac.cpp) $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP))

# a build that fails leaves its binary missing, which the runner reports as a failure
oc-unit:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory oc-unit-build
	python3 dv/unit/dpd/run_unit.py --suite oc-unit --jobs $(or $(JOBS),2) $(if $(RESULT_FILE),--result-file $(RESULT_FILE)) \
	  $(OC_UNIT_BINARY)
