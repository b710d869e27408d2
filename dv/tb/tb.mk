BUILD ?= build
TB_DIR := $(BUILD)/tb
TB_JOBS ?= $(or $(JOBS),2)
TB_THREADS ?= 1

# with TB_PREBUILT set the suites use the binaries as they are, so suites that share a build can
# run side by side after one build
TB_REDUCED_DEP := $(if $(TB_PREBUILT),,tb-build-reduced)
TB_SHIPPED_DEP := $(if $(TB_PREBUILT),,tb-build-shipped)
TB_MACROS_DEP := $(if $(TB_PREBUILT),,tb-build-macros)
TB_VERILATOR ?= verilator

TB_SOURCES := $(abspath $(wildcard dv/tb/tb_*.cpp) $(wildcard dv/model/crb_model_*.cpp) dv/model/crb_float_adapt.cpp)

TB_VFLAGS := --cc --exe --build -j $(TB_JOBS) $(VERILATOR_CXX) --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module crb_dfe_top -o Vtb

# chains carriers stages generators branches
TB_REDUCED := 2 2 3 2 3
TB_SHIPPED := 4 4 3 8 12

tb_params = -GNUM_CHAINS=$(1) -GNUM_CARRIERS=$(2) -GNUM_STAGES=$(3) -GNUM_GENERATORS=$(4) -GNUM_BRANCHES=$(5) \
  -CFLAGS "-std=c++17 -DTB_CHAINS=$(1) -DTB_CARRIERS=$(2) -DTB_STAGES=$(3) -DTB_GENERATORS=$(4) \
  -DTB_BRANCHES=$(5) -I$(abspath dv/model) -I$(abspath sw) -I$(abspath dv/tb)"

.PHONY: tb-build tb-build-reduced tb-build-shipped tb-build-macros tb-test tb-smoke tb-throughput tb-test-macros

tb-build: tb-build-reduced tb-build-shipped

# the reduced build carries the coverage hook, which writes only when CRB_COVERAGE_DIR is set
tb_coverage = $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(TB_DIR)/$(1)/coverage_bind.sv $(COV_HOOK_CPP))
TB_COVERAGE = $(call tb_coverage,reduced)

tb-build-reduced:
	mkdir -p $(TB_DIR)/reduced
	$(if $(COVERAGE),$(call cov_bind,crb_dfe_top,$(TB_DIR)/reduced))
	$(TB_VERILATOR) $(TB_VFLAGS) -Mdir $(TB_DIR)/reduced $(call tb_params,$(word 1,$(TB_REDUCED)),$(word 2,$(TB_REDUCED)),$(word 3,$(TB_REDUCED)),$(word 4,$(TB_REDUCED)),$(word 5,$(TB_REDUCED))) \
	  -F rtl/crb_dfe.f $(TB_SOURCES) $(TB_COVERAGE) > $(TB_DIR)/reduced/build.log 2>&1 || (tail -40 $(TB_DIR)/reduced/build.log; exit 1)

# Verilator's worker threads spin while the lockstep model runs on the main thread, so more than
# one thread costs about twice the CPU time for little gain
tb-build-shipped:
	mkdir -p $(TB_DIR)/shipped
	$(TB_VERILATOR) $(TB_VFLAGS) --threads $(TB_THREADS) -Mdir $(TB_DIR)/shipped $(call tb_params,$(word 1,$(TB_SHIPPED)),$(word 2,$(TB_SHIPPED)),$(word 3,$(TB_SHIPPED)),$(word 4,$(TB_SHIPPED)),$(word 5,$(TB_SHIPPED))) \
	  -F rtl/crb_dfe.f $(TB_SOURCES) > $(TB_DIR)/shipped/build.log 2>&1 || (tail -40 $(TB_DIR)/shipped/build.log; exit 1)

tb-test: $(TB_REDUCED_DEP)
	RESULT_FILE=$(RESULT_FILE) dv/tb/run_tests.sh $(TB_DIR)/reduced/Vtb dv/tb/tests_reduced.txt $(TB_DIR)/logs $(TB_JOBS)

tb-smoke: $(TB_SHIPPED_DEP)
	RESULT_FILE=$(RESULT_FILE) dv/tb/run_tests.sh $(TB_DIR)/shipped/Vtb dv/tb/tests_shipped.txt $(TB_DIR)/logs-shipped 1

tb-throughput: $(TB_SHIPPED_DEP)
	RESULT_FILE=$(RESULT_FILE) dv/tb/run_tests.sh $(TB_DIR)/shipped/Vtb dv/tb/tests_throughput.txt $(TB_DIR)/logs-throughput 1

# the reduced build again with CRB_ASAP7_MACROS and the macro models, so that the capture buffers
# and the accumulator's problem memory are macro grids as in synthesis
tb-build-macros:
	mkdir -p $(TB_DIR)/macros
	$(if $(COVERAGE),$(call cov_bind,crb_dfe_top,$(TB_DIR)/macros))
	$(TB_VERILATOR) $(TB_VFLAGS) -Mdir $(TB_DIR)/macros $(call tb_params,$(word 1,$(TB_REDUCED)),$(word 2,$(TB_REDUCED)),$(word 3,$(TB_REDUCED)),$(word 4,$(TB_REDUCED)),$(word 5,$(TB_REDUCED))) \
	  -F rtl/crb_dfe.f $(MACRO_VFLAGS) $(TB_SOURCES) $(call tb_coverage,macros) > $(TB_DIR)/macros/build.log 2>&1 || (tail -40 $(TB_DIR)/macros/build.log; exit 1)

tb-test-macros: $(TB_MACROS_DEP)
	RESULT_FILE=$(RESULT_FILE) dv/tb/run_tests.sh $(TB_DIR)/macros/Vtb dv/tb/tests_macros.txt $(TB_DIR)/logs-macros $(TB_JOBS)
