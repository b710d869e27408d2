# layout of single units from their synthesis netlists, one flow run each
PNR_BUILD ?= $(BUILD)/pnr
PNR_MAX_CELLS ?= 60000
# parent:child, a unit above the limit laid out without the instances of a child module laid out on its own
PNR_CUT ?= crb_cfr_cancel:crb_cfr_pulse_gen
PNR_MODULES ?=
PNR_TIME_LIMIT ?= 14400
PNR_DEADLINE ?=
PNR_MEMORY_KB ?= 18000000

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
PNR_FLOW := env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/pnr_config.mk NUM_CORES=$(NUM_CORES) \
  PNR_FLOORPLANS=$(abspath $(PNR_BUILD))/floorplan
PNR_SUMMARY := python3 $(SYN_DIR)/pnr_summary.py --build $(PNR_BUILD) --scope $(PNR_BUILD)/scope.json

.PHONY: pnr pnr-summary

# the units in scope follow from the synthesis counts, so every unit is synthesized first
$(PNR_BUILD)/scope.mk: $(NETLISTS) $(HIER)/units.mk $(SYN_DIR)/pnr_scope.py FORCE
	mkdir -p $(PNR_BUILD)
	python3 $(SYN_DIR)/pnr_scope.py --hier $(HIER) --build $(BUILD) --max-cells $(PNR_MAX_CELLS) \
	  --cut $(PNR_CUT) --out $(PNR_BUILD) --lef-dir $(FLOW_HOME)/platforms/asap7/lef --utilization $(PNR_UTILIZATION) \
	  --macro-halo $(PNR_MACRO_HALO) --macro-channel $(PNR_MACRO_CHANNEL) --pin-pitch $(PNR_PIN_PITCH) \
	  --pin-room $(PNR_PIN_ROOM) --port-buffer-area $(PNR_PORT_BUFFER_AREA) --core-margin $(PNR_CORE_MARGIN)

$(PNR_BUILD)/floorplan/%.mk: $(PNR_BUILD)/scope.mk ;

ifneq ($(filter pnr,$(MAKECMDGOALS)),)
include $(PNR_BUILD)/scope.mk
endif

# smallest first, and only the listed modules or units where PNR_MODULES is given
PNR_UNITS := $(if $(PNR_MODULES),$(foreach unit,$(PNR_SCOPE),$(if $(filter $(unit) $(firstword $(subst __, ,$(unit))),$(PNR_MODULES)),$(unit))),$(PNR_SCOPE))
PNR_REPORTS := $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/pnr.rpt)

pnr: $(PNR_REPORTS)
	$(PNR_SUMMARY) | tee $(PNR_BUILD)/summary.txt
	! grep -q '^FAIL' $(PNR_BUILD)/summary.txt

pnr-summary:
	$(PNR_SUMMARY)

# A failed or stopped run still writes its status, so that the summary lists every unit. A run is not
# started with less than a minute left before PNR_DEADLINE.
$(PNR_BUILD)/%/status.txt: $(BUILD)/%/netlist.v $$(foreach unit,$$(HIER_BELOW_$$*),$(BUILD)/$$(unit)/netlist.v) \
  $(PNR_BUILD)/floorplan/%.mk $(SYN_DIR)/pnr_config.mk $(SYN_DIR)/config.mk $(SYN_DIR)/pnr.sdc $$(if $$(PNR_REMOVE_$$*),$(SYN_DIR)/pnr_cut.tcl)
	limit=$(PNR_TIME_LIMIT); \
	if [ -n "$(PNR_DEADLINE)" ]; then \
	  left=$$(( $$(date -d "$(PNR_DEADLINE)" +%s) - $$(date +%s) )); \
	  if [ $$left -lt $$limit ]; then limit=$$left; fi; \
	fi; \
	if [ $$limit -lt 60 ]; then echo "$*: not started, $$limit s left before $(PNR_DEADLINE)"; exit 1; fi; \
	rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$* && cd $(PNR_BUILD)/$* && \
	netlists="$(abspath $(filter %.v,$^))" && \
	if [ -n "$(PNR_REMOVE_$*)" ]; then \
	  CUT_LIBS="$$($(PNR_FLOW) DESIGN_NAME=$* print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  CUT_NETLISTS="$$netlists" CUT_TOP=$* CUT_MODULES="$(PNR_REMOVE_$*)" CUT_CLOCK=i_clk CUT_OUT=cut.v \
	  yosys -q -l cut.log -c $(SYN_DIR)/pnr_cut.tcl > /dev/null && netlists=$(abspath $(PNR_BUILD))/$*/cut.v; \
	fi && \
	ulimit -v $(PNR_MEMORY_KB) && \
	{ $(TIME) flow_time.txt timeout $$limit $(PNR_FLOW) DESIGN_NAME=$* \
	    SYNTH_NETLIST_FILES="$$netlists" finish > flow.log 2>&1 && status=0 || status=$$?; } && \
	printf 'flow %s\nlimit %s\n' $$status $$limit > status.tmp
	mv $(PNR_BUILD)/$*/status.tmp $@

# the report ends with a done line, which the summary requires
$(PNR_BUILD)/%/pnr.rpt: $(PNR_BUILD)/%/status.txt $(SYN_DIR)/pnr_report.tcl
	rm -f $@ $@.tmp
	cd $(PNR_BUILD)/$* && ulimit -v $(PNR_MEMORY_KB) && \
	  { $(PNR_FLOW) DESIGN_NAME=$* PNR_REPORT=$(abspath $@).tmp RUN_SCRIPT=$(SYN_DIR)/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=7_pnr_report run > report.log 2>&1 || true; }
	touch $@.tmp
	mv $@.tmp $@
