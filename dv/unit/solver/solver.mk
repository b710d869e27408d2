BUILD ?= build
VERILATOR ?= verilator

SOLVER_UNIT_BUILD = $(BUILD)/solver_unit
SOLVER_UNIT_BINARY = $(SOLVER_UNIT_BUILD)/solver_unit_tb
SOLVER_UNIT_FILELIST ?= rtl/adapt/solver/crb_solver.f
SOLVER_UNIT_SOURCES := rtl/pkg/crb_pkg.sv rtl/pkg/crb_adapt_pkg.sv rtl/pkg/crb_rsqrt_seed_pkg.sv $(wildcard rtl/common/*.sv) \
	$(wildcard $(dir $(SOLVER_UNIT_FILELIST))*.sv) $(SOLVER_UNIT_FILELIST) \
	$(wildcard dv/unit/solver/*.sv dv/unit/solver/*.cpp dv/unit/solver/*.h) \
	dv/unit/accum/accum_stimulus.h dv/model/crb_model_solver.cpp dv/model/crb_model_solver.h \
	dv/model/crb_model_accum.cpp dv/model/crb_model_accum.h dv/model/crb_float_adapt.cpp \
	dv/model/crb_float_adapt.h dv/model/crb_model_stream.h $(RAM_DEPS)

.PHONY: solver-unit solver-unit-build

solver-unit-build: $(SOLVER_UNIT_BINARY)

$(SOLVER_UNIT_BINARY): $(SOLVER_UNIT_SOURCES)
	rm -f $@
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_solver_unit_top,$(@D)))
	$(VERILATOR) --cc --exe --build -j $(or $(JOBS),2) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --top-module crb_solver_unit_top --Mdir $(@D) -o solver_unit_tb \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath dv/unit/accum)" \
	  rtl/pkg/crb_pkg.sv rtl/pkg/crb_adapt_pkg.sv rtl/pkg/crb_rsqrt_seed_pkg.sv $(wildcard rtl/common/*.sv) -F $(SOLVER_UNIT_FILELIST) $(RAM_VFLAGS) \
	  dv/unit/solver/crb_solver_unit_top.sv $(abspath dv/unit/solver/solver_unit_tb.cpp) \
	  $(abspath dv/model/crb_model_solver.cpp) $(abspath dv/model/crb_model_accum.cpp) \
	  $(abspath dv/model/crb_float_adapt.cpp) $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP))

# a build that fails leaves its binary missing, which the runner reports as a failure; the
# lstsq test writes its case file into the build folder and runs dv/scripts/solver_lstsq.py
solver-unit:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory solver-unit-build
	SOLVER_UNIT_WORK=$(abspath $(SOLVER_UNIT_BUILD)) python3 dv/unit/dpd/run_unit.py --suite solver-unit --jobs $(or $(JOBS),2) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE)) $(SOLVER_UNIT_BINARY)

# the unit bench again with CRB_ASAP7_MACROS and the macro models, in a build folder of its own
.PHONY: solver-unit-macros

solver-unit-macros:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) solver-unit SOLVER_UNIT_BUILD=$(BUILD)/solver_unit_macros RAM_VFLAGS="$(MACRO_VFLAGS)"
