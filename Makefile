SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
TOP := crb_dfe_top
RTL_F := rtl/crb_dfe.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

export TMPDIR := /tmp

RESULTS := $(BUILD)/results
COVERAGE ?= 1

# one C++ file per Verilator split, so that a change recompiles only the files it touches, and -O2
# for the code that runs every clock only
VERILATOR_CXX := --output-groups 0 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# paths are hashed relative to the tree, so the mutant copies hit the objects of the tree's own builds
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros
endif

.PHONY: all lint lint-verilator lint-slang elab test tables-check formal mutants synth equiv pnr clean

all: lint elab test

# lint on the shipped build
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -F $(RTL_F)

lint-slang:
	$(SLANG) --top $(TOP) -Wextra -Werror -F $(RTL_F)

# elaboration checks: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

include dv/model/model.mk
include dv/macros/macros.mk
include dv/unit/cfr/cfr.mk
include dv/unit/dpd/dpd.mk
include dv/unit/band/band.mk
include dv/tb/tb.mk
include dv/tb/stats.mk
include dv/tb/adapt.mk
include dv/scripts/duc.mk
include dv/unit/oc/oc.mk
include dv/unit/accum/accum.mk
include dv/unit/solver/solver.mk
include dv/unit/ram/ram.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/gls/gls.mk

# every suite writes one "N passed, N failed" line into its results file; the suites of a group run
# one after the other, and at most $(JOBS) groups run at a time, so that no run is starved into its
# wall-clock limit on a small machine
TEST_GROUPS := adapt-target adapt-target-seed2 adapt-target-wiener tb-throughput tb-smoke,stats-smoke \
  tb-test stats-test,duc-spectrum tb-test-macros cfr-unit,cfr-target,cfr-bound accum-unit,solver-unit \
  accum-unit-macros,cfr-unit-macros,dpd-unit-macros,solver-unit-macros,ram-unit-macros \
  duc-tables-check,tables-check,model-test,dpd-unit,oc-unit,band-unit
comma := ,
TEST_SUITES := $(subst $(comma), ,$(TEST_GROUPS))

# start order, longest first by the group times of a make test run (the .time files of each suite); a
# group not named here starts first, as if it were the longest
TEST_ORDER := tb-test accum-unit-macros,cfr-unit-macros,dpd-unit-macros,solver-unit-macros,ram-unit-macros \
  duc-tables-check,tables-check,model-test,dpd-unit,oc-unit,band-unit accum-unit,solver-unit tb-smoke,stats-smoke \
  stats-test,duc-spectrum adapt-target-wiener cfr-unit,cfr-target,cfr-bound adapt-target adapt-target-seed2 \
  tb-throughput tb-test-macros
TEST_START := $(filter-out $(TEST_ORDER),$(TEST_GROUPS)) $(filter $(TEST_GROUPS),$(TEST_ORDER))

# the suites that coverage reads get their own data folder
test-group-%:
	for suite in $(subst $(comma), ,$*); do \
	  coverage=; \
	  case " $(COV_SUITES) " in *" $$suite "*) coverage=$(abspath $(RESULTS))/coverage/$$suite; mkdir -p $$coverage;; esac; \
	  TIMEFORMAT="%0R s wall, %0U s user, %0S s system"; \
	  { time env $${coverage:+CRB_COVERAGE_DIR=$$coverage} $(MAKE) --no-print-directory $$suite TB_PREBUILT=1 \
	    RESULT_FILE=$(abspath $(RESULTS))/$$suite.txt > $(RESULTS)/$$suite.log 2>&1 \
	    || echo "$$suite: exit status $$?" >> $(RESULTS)/$$suite.log; } 2> $(RESULTS)/$$suite.time; \
	done

# Verilator's own make joins the job server of the build step, so the three top-level builds share
# $(JOBS) compile jobs
test:
	rm -rf $(RESULTS)
	mkdir -p $(RESULTS)
	$(MAKE) --no-print-directory -j$(JOBS) tb-build-reduced tb-build-shipped tb-build-macros > $(RESULTS)/tb-build.log 2>&1 \
	  || { tail -40 $(RESULTS)/tb-build.log; echo "tb-build: exit status 1" >> $(RESULTS)/tb-build.log; }
	$(MAKE) --no-print-directory -j$(JOBS) $(addprefix test-group-,$(TEST_START))
	status=0; \
	for suite in $(TEST_SUITES); do \
	  echo "==== $$suite"; cat $(RESULTS)/$$suite.log; \
	  if grep -q "^$$suite: exit status" $(RESULTS)/$$suite.log; then status=1; fi; \
	  if [ ! -s $(RESULTS)/$$suite.txt ]; then echo "$$suite: no result line"; echo "0 passed, 1 failed" > $(RESULTS)/$$suite.txt; status=1; fi; \
	done; \
	for suite in $(TEST_SUITES); do printf '%-18s %-28s %s\n' $$suite "$$(cat $(RESULTS)/$$suite.txt)" "$$(cat $(RESULTS)/$$suite.time)"; done; \
	cat $(RESULTS)/*.txt | awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3 } END { printf "test: %d passed, %d failed\n", p, f; exit (f > 0) }' || status=1; \
	exit $$status

# committed constant tables equal their generators' output
tables-check:
	mkdir -p $(BUILD)/tables
	passed=0; failed=0; \
	if $(PYTHON) dv/scripts/gen_oc_tables.py --check rtl/oc/crb_oc_table_pkg.sv; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(PYTHON) dv/scripts/gen_rsqrt_seed.py --out $(BUILD)/tables/crb_rsqrt_seed_pkg.sv \
	  && cmp $(BUILD)/tables/crb_rsqrt_seed_pkg.sv rtl/pkg/crb_rsqrt_seed_pkg.sv; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(PYTHON) dv/scripts/gen_solver_tables.py --out $(BUILD)/tables/crb_solver_table_pkg.sv \
	  && cmp $(BUILD)/tables/crb_solver_table_pkg.sv rtl/adapt/solver/crb_solver_table_pkg.sv; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(PYTHON) dv/scripts/gen_align_interp.py --check rtl/adapt/capture/crb_align_interp_pkg.sv; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(PYTHON) dv/scripts/gen_band_coef.py --check rtl/dpd/crb_band_coef_pkg.sv; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	line="$$passed passed, $$failed failed"; echo "$$line"; \
	[ -z "$(RESULT_FILE)" ] || echo "$$line" > "$(RESULT_FILE)"; \
	[ $$failed -eq 0 ]

# proofs, each suite writing one "N passed, N failed" line
FORMAL_SUITES := formal-counter formal-dpd-bank formal-adapt-own formal-axi-mem formal-band-split

# the suites run side by side, at most $(JOBS) at a time, and their own checks share the $(JOBS) cores
# between them, so that no check is slowed into its 600 s limit on a small machine
formal:
	rm -rf $(RESULTS)/formal
	mkdir -p $(RESULTS)/formal
	status=0; \
	suites=$(words $(FORMAL_SUITES)); [ $$suites -le $(JOBS) ] || suites=$(JOBS); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-run-,$(FORMAL_SUITES)) \
	  FORMAL_JOBS=$$(( ($(JOBS) + suites - 1) / suites )) || status=1; \
	for suite in $(FORMAL_SUITES); do \
	  echo "==== $$suite"; cat $(RESULTS)/formal/$$suite.log; \
	  [ -s $(RESULTS)/formal/$$suite.txt ] || { echo "$$suite: no result line"; echo "0 passed, 1 failed" > $(RESULTS)/formal/$$suite.txt; status=1; }; \
	done; \
	for suite in $(FORMAL_SUITES); do printf '%-18s %-28s %s\n' $$suite "$$(cat $(RESULTS)/formal/$$suite.txt)" "$$(cat $(RESULTS)/formal/$$suite.time)"; done; \
	cat $(RESULTS)/formal/*.txt | awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3 } END { printf "formal: %d passed, %d failed\n", p, f; exit (f > 0) }' || status=1; \
	exit $$status

formal-run-%:
	TIMEFORMAT="%0R s wall, %0U s user, %0S s system"; \
	{ time $(MAKE) --no-print-directory $* RESULT_FILE=$(abspath $(RESULTS))/formal/$*.txt > $(RESULTS)/formal/$*.log 2>&1; } \
	  2> $(RESULTS)/formal/$*.time

# deliberate one-line faults from the mutant table, each run on a copy of the tree
mutants:
	mkdir -p $(BUILD)/mutants
	$(PYTHON) dv/mutants/run_mutants.py --work $(abspath $(BUILD))/mutants $(if $(CCACHE_DIR),--cache $(CCACHE_DIR)) \
	  --result-file $(abspath $(BUILD))/mutants/summary.txt

# unit synthesis and timing, outside CI
synth:
	$(MAKE) -C syn -j2 synth BUILD=$(abspath $(BUILD))/syn

# the units of this tree proved equivalent to those that make synth last mapped, outside CI
equiv:
	$(MAKE) -C syn equiv BUILD=$(abspath $(BUILD))/syn

# layout of every unit, whole or with its child units as blocks, outside CI
pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)
