# layout of single units from their synthesis netlists, one flow run each
PNR_BUILD ?= $(BUILD)/pnr
PNR_MODULES ?= crb_cfr_mem_port crb_cfr_pulse_gen crb_dac_port crb_timing crb_axi_mem
PNR_TIME_LIMIT ?= 3600
PNR_MEMORY_KB ?= 18000000

PNR_UNITS := $(foreach module,$(PNR_MODULES),$(filter $(module)__%,$(HIER_UNITS)))
PNR_FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/pnr_config.mk NUM_CORES=$(NUM_CORES)
PNR_REPORTS := $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/pnr.rpt)

.PHONY: pnr pnr-summary
pnr: $(PNR_REPORTS)
	python3 $(SYN_DIR)/pnr_summary.py --build $(PNR_BUILD) --time-limit $(PNR_TIME_LIMIT) --all-units $(HIER_UNITS) -- $(PNR_UNITS) | tee $(PNR_BUILD)/summary.txt
	! grep -q '^FAIL' $(PNR_BUILD)/summary.txt

pnr-summary:
	python3 $(SYN_DIR)/pnr_summary.py --build $(PNR_BUILD) --time-limit $(PNR_TIME_LIMIT) --all-units $(HIER_UNITS) -- $(PNR_UNITS)

# a failed or stopped run still writes its status, so that the summary lists every unit
$(PNR_BUILD)/%/status.txt: $(BUILD)/%/netlist.v $$(foreach unit,$$(HIER_BELOW_$$*),$(BUILD)/$$(unit)/netlist.v) \
  $(SYN_DIR)/pnr_config.mk $(SYN_DIR)/config.mk $(SYN_DIR)/pnr.sdc
	rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$*
	cd $(PNR_BUILD)/$* && ulimit -v $(PNR_MEMORY_KB) && \
	  { $(TIME) flow_time.txt timeout $(PNR_TIME_LIMIT) $(PNR_FLOW) DESIGN_NAME=$* \
	    SYNTH_NETLIST_FILES="$(filter %.v,$^)" finish > flow.log 2>&1 && status=0 || status=$$?; } && \
	  echo "flow $$status" > status.tmp
	mv $(PNR_BUILD)/$*/status.tmp $@

# the report ends with a done line, which the summary requires
$(PNR_BUILD)/%/pnr.rpt: $(PNR_BUILD)/%/status.txt $(SYN_DIR)/pnr_report.tcl
	rm -f $@ $@.tmp
	cd $(PNR_BUILD)/$* && ulimit -v $(PNR_MEMORY_KB) && \
	  { $(PNR_FLOW) DESIGN_NAME=$* PNR_REPORT=$@.tmp RUN_SCRIPT=$(SYN_DIR)/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=7_pnr_report run > report.log 2>&1 || true; }
	touch $@.tmp
	mv $@.tmp $@
