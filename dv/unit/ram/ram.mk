BUILD ?= build
VERILATOR ?= verilator

RAM_UNIT_BUILD = $(BUILD)/ram_unit_macros
RAM_UNIT_BINARY = $(RAM_UNIT_BUILD)/ram_unit_tb
RAM_UNIT_SOURCES := $(wildcard rtl/common/crb_ram_*.sv) $(MACRO_MODELS) $(wildcard dv/unit/ram/*.sv dv/unit/ram/*.cpp)

.PHONY: ram-unit-macros ram-unit-macros-build

ram-unit-macros-build: $(RAM_UNIT_BINARY)

# the RAM wrappers alone, on the macro models, at the shipped shapes and at shapes that reach the
# grids' other rows, columns and padding
$(RAM_UNIT_BINARY): $(RAM_UNIT_SOURCES)
	rm -f $@
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_ram_unit_top,$(@D)))
	$(VERILATOR) --cc --exe --build -j $(or $(JOBS),2) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --top-module crb_ram_unit_top --Mdir $(@D) -o ram_unit_tb -CFLAGS "-std=c++17" \
	  $(wildcard rtl/common/crb_ram_*.sv) $(MACRO_VFLAGS) dv/unit/ram/crb_ram_1rw_check.sv dv/unit/ram/crb_ram_1r1w_check.sv \
	  dv/unit/ram/crb_ram_unit_top.sv $(abspath dv/unit/ram/ram_unit_tb.cpp) \
	  $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP))

# a build that fails leaves its binary missing, which the runner reports as a failure
ram-unit-macros:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory ram-unit-macros-build
	python3 dv/unit/dpd/run_unit.py --suite ram-unit-macros --jobs $(or $(JOBS),2) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE)) $(RAM_UNIT_BINARY)
