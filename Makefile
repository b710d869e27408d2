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

.PHONY: all lint lint-verilator lint-slang elab test mutants synth clean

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
include dv/unit/cfr/cfr.mk
include dv/unit/dpd/dpd.mk
include dv/tb/tb.mk
include dv/scripts/duc.mk
include dv/unit/oc/oc.mk

# every suite writes one "N passed, N failed" line into its results file
TEST_SUITES := duc-tables-check model-test cfr-unit cfr-target dpd-unit oc-unit tb-test duc-spectrum tb-smoke tb-throughput

test:
	rm -rf $(RESULTS)
	mkdir -p $(RESULTS)
	status=0; \
	for suite in $(TEST_SUITES); do \
	  $(MAKE) --no-print-directory $$suite RESULT_FILE=$(abspath $(RESULTS))/$$suite.txt || status=1; \
	  if [ ! -s $(RESULTS)/$$suite.txt ]; then echo "$$suite: no result line" ; echo "0 passed, 1 failed" > $(RESULTS)/$$suite.txt; status=1; fi; \
	done; \
	cat $(RESULTS)/*.txt | awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3 } END { printf "test: %d passed, %d failed\n", p, f; exit (f > 0) }' || status=1; \
	exit $$status

# deliberate one-line faults from the mutant table, each run on a copy of the tree
mutants:
	mkdir -p $(BUILD)/mutants
	$(PYTHON) dv/mutants/run_mutants.py --work $(abspath $(BUILD))/mutants --result-file $(abspath $(BUILD))/mutants/summary.txt

# unit synthesis and timing, outside CI
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)
