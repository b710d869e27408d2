# layout of every unit: whole up to PNR_WHOLE_CELLS, otherwise its own netlist with its child units as blocks
PNR_BUILD ?= $(BUILD)/pnr
PNR_WHOLE_CELLS ?= 40000
PNR_MODULES ?=
PNR_TIME_LIMIT ?= 14400
PNR_DEADLINE ?=
PNR_MEMORY_KB ?= 18000000

# top routing layer of a run by its height above the whole runs, the power pins included
PNR_LAYERS := M5 M6 M7 M8 M9

# Concurrent runs follow from the machine's memory, with a detailed route of 40,000 cells at about 9 GB,
# and the cores are shared among them.
PNR_RUN_KB ?= 9500000
ifndef PNR_JOBS
PNR_JOBS := $(shell awk -v run=$(PNR_RUN_KB) '/^MemTotal:/ { jobs = int($$2 / run); print (jobs < 1 ? 1 : jobs) }' /proc/meminfo)
endif
ifndef PNR_NUM_CORES
PNR_NUM_CORES := $(shell cores=$$(( $$(nproc) / $(PNR_JOBS) )); echo $$(( cores < 1 ? 1 : cores )))
endif

# floorplan rule of pnr_scope.py
PNR_UTILIZATION ?= 45
PNR_MACRO_CHANNEL ?= 5
PNR_MACRO_HALO := $(firstword $(shell sed -n 's/^export MACRO_PLACE_HALO *= *//p' $(SYN_DIR)/config.mk))
PNR_CORE_MARGIN := 2
# two tracks of M4 and M5, the pin placer's default spacing
PNR_PIN_PITCH := 0.096
PNR_PIN_ROOM := 1.25
# BUFx2_ASAP7_75t_R, which the flow puts on every port bit
PNR_PORT_BUFFER_AREA := 0.0729

# the flow's own rules are serial, so the flow runs without the jobserver and -k of an outer make -j
PNR_FLOW := env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/pnr_config.mk \
  NUM_CORES=$(PNR_NUM_CORES) PNR_LAYOUTS=$(abspath $(PNR_BUILD))
PNR_SUMMARY := python3 $(SYN_DIR)/pnr_summary.py --build $(PNR_BUILD) --scope $(PNR_BUILD)/scope.json

.PHONY: pnr pnr-runs pnr-summary

# the runs follow from the synthesis counts, so every unit is synthesized first
$(PNR_BUILD)/scope.mk: $(NETLISTS) $(HIER)/units.mk $(SYN_DIR)/pnr_scope.py FORCE
	mkdir -p $(PNR_BUILD)
	python3 $(SYN_DIR)/pnr_scope.py --hier $(HIER) --build $(BUILD) --whole-cells $(PNR_WHOLE_CELLS) --layers $(PNR_LAYERS) \
	  --out $(PNR_BUILD) --lef-dir $(FLOW_HOME)/platforms/asap7/lef --utilization $(PNR_UTILIZATION) \
	  --macro-halo $(PNR_MACRO_HALO) --macro-channel $(PNR_MACRO_CHANNEL) --pin-pitch $(PNR_PIN_PITCH) \
	  --pin-room $(PNR_PIN_ROOM) --port-buffer-area $(PNR_PORT_BUFFER_AREA) --core-margin $(PNR_CORE_MARGIN)

$(PNR_BUILD)/runs/%.mk: $(PNR_BUILD)/scope.mk ;

ifneq ($(filter pnr pnr-runs,$(MAKECMDGOALS)),)
include $(PNR_BUILD)/scope.mk
endif

# largest first, and only the listed modules or units where PNR_MODULES is given, with the runs of their blocks
PNR_SELECTED := $(foreach unit,$(PNR_RUNS),$(if $(filter $(unit) $(firstword $(subst __, ,$(unit))),$(PNR_MODULES)),$(unit)))
pnr_with_blocks = $(foreach unit,$(1),$(unit) $(call pnr_with_blocks,$(PNR_BLOCKS_$(unit))))
PNR_UNITS := $(if $(PNR_MODULES),$(filter $(call pnr_with_blocks,$(PNR_SELECTED)),$(PNR_RUNS)),$(PNR_RUNS))
PNR_REPORTS := $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/pnr.rpt)
# named targets, because a parent's run and its blocks' runs come from the same rule, which make does not chain
PNR_STATUS := $(foreach unit,$(PNR_RUNS),$(PNR_BUILD)/$(unit)/status.txt)

pnr: $(PNR_BUILD)/scope.mk
	$(if $(PNR_MODULES),$(if $(PNR_SELECTED),,$(error PNR_MODULES ($(PNR_MODULES)) names no layout run)))
	@echo "pnr: $(PNR_JOBS) runs at a time, $(PNR_NUM_CORES) cores each"
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-runs PNR_JOBS=$(PNR_JOBS) PNR_NUM_CORES=$(PNR_NUM_CORES) || \
	  echo "pnr: some runs were not started or not reported"
	$(PNR_SUMMARY) | tee $(PNR_BUILD)/summary.txt
	! grep -q '^FAIL' $(PNR_BUILD)/summary.txt

pnr-runs: $(PNR_REPORTS)

pnr-summary:
	$(PNR_SUMMARY)

# A failed or stopped run still writes its status, so that the summary lists every run. A run is not started
# with less than a minute left before PNR_DEADLINE, nor before every child block has its abstract. A run whose
# layout is a block of a parent ends with the abstract.
$(PNR_STATUS): $(PNR_BUILD)/%/status.txt: $(BUILD)/%/netlist.v $$(foreach unit,$$(PNR_LINKED_$$*),$(BUILD)/$$(unit)/netlist.v) \
  $$(foreach block,$$(PNR_BLOCKS_$$*),$(PNR_BUILD)/$$(block)/status.txt) $(PNR_BUILD)/runs/%.mk \
  $(SYN_DIR)/pnr_config.mk $(SYN_DIR)/config.mk $(SYN_DIR)/pnr.sdc $(SYN_DIR)/pnr_pdn.tcl
	limit=$(PNR_TIME_LIMIT); \
	if [ -n "$(PNR_DEADLINE)" ]; then \
	  left=$$(( $$(date -d "$(PNR_DEADLINE)" +%s) - $$(date +%s) )); \
	  if [ $$left -lt $$limit ]; then limit=$$left; fi; \
	fi; \
	if [ $$limit -lt 60 ]; then echo "$*: not started, $$limit s left before $(PNR_DEADLINE)"; exit 1; fi; \
	rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$* && \
	missing=""; \
	for block in $(PNR_BLOCKS_$*); do \
	  for view in .lef _WC.lib _BC.lib; do \
	    [ -s $(PNR_BUILD)/$$block/results/asap7/$$block/base/$$block$$view ] || missing="$$missing $$block$$view"; \
	  done; \
	done; \
	cd $(PNR_BUILD)/$* && \
	if [ -n "$$missing" ]; then \
	  printf 'flow blocked\nlimit %s\nmissing%s\n' $$limit "$$missing" > status.tmp; \
	else \
	  if [ "$(PNR_MODE_$*)" = blocks ]; then \
	    python3 $(SYN_DIR)/pnr_scope.py --parent $* --scope $(abspath $(PNR_BUILD))/scope.json --layouts $(abspath $(PNR_BUILD)); \
	  fi && \
	  ulimit -v $(PNR_MEMORY_KB) && \
	  { $(TIME) flow_time.txt timeout $$limit $(PNR_FLOW) DESIGN_NAME=$* \
	      SYNTH_NETLIST_FILES="$(abspath $(filter %.v,$^))" $(if $(filter $*,$(PNR_ABSTRACTS)),generate_abstract,finish) \
	      > flow.log 2>&1 && status=0 || status=$$?; } && \
	  printf 'flow %s\nlimit %s\n' $$status $$limit > status.tmp; \
	fi
	mv $(PNR_BUILD)/$*/status.tmp $@

# the report ends with a done line, which the summary requires
$(PNR_STATUS:status.txt=pnr.rpt): $(PNR_BUILD)/%/pnr.rpt: $(PNR_BUILD)/%/status.txt $(SYN_DIR)/pnr_report.tcl
	rm -f $@ $@.tmp
	if grep -q '^flow blocked' $<; then touch $@.tmp; else \
	  cd $(PNR_BUILD)/$* && ulimit -v $(PNR_MEMORY_KB) && \
	  { $(PNR_FLOW) DESIGN_NAME=$* PNR_REPORT=$(abspath $@).tmp RUN_SCRIPT=$(SYN_DIR)/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=7_pnr_report run > report.log 2>&1 || true; }; \
	  touch $@.tmp; \
	fi
	mv $@.tmp $@
