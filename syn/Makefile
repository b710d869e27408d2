# bottom-up synthesis at shipped size, one flow run per unique module, and pre-placement timing at WC and BC
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DELETE_ON_ERROR:

BUILD ?= ../build/syn
TOP ?= crb_dfe_top
TOP_PARAMS ?=
FILE_LIST ?= ../rtl/crb_dfe.f
# flat, or modules: the top's children timed on their own and the top against port models of them
TOP_TIMING ?= modules
NUM_CORES ?= 2

# units even where they have one instance, and the only ones timed besides the top; the last two lines cut the
# largest units into parts that can be laid out one by one
UNITS ?= crb_timing crb_duc crb_cfr_stage crb_cfr_cancel crb_band_split crb_dpd_actuator crb_out_cond crb_dac_port crb_regs crb_axi_mem \
  crb_tx_chain crb_adapt_engine crb_capture crb_align crb_corr_accum crb_solver crb_lut_synth crb_adapt_seq \
  crb_regs_adapt crb_stats crb_protect \
  crb_duc_halfband crb_duc_x3 crb_align_gain_sum crb_align_refine crb_align_apply crb_solver_work crb_ram_1r1w_array \
  crb_accum_scale crb_accum_power

# address space per run, in KiB
SYNTH_MEMORY_KB ?= 8000000
STA_MEMORY_KB ?= 20000000

SYN_DIR := $(abspath .)
HIER := $(abspath $(BUILD))/hier/$(TOP)
UNIT_DIR := $(abspath $(BUILD))/units
RTL_FILES := $(shell $(SYN_DIR)/rtl_files.sh $(abspath $(FILE_LIST)))
FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk NUM_CORES=$(NUM_CORES) \
  VERILOG_FILES="$(RTL_FILES) $(SYN_DIR)/asap7_macros.sv"
TIME := /usr/bin/time -v -o

.PHONY: synth hier equiv FORCE
synth: $(BUILD)/summary_$(TOP).txt
	cat $<
	! grep -q '^FAIL' $<

hier: $(HIER)/units.mk

# content of the sources, because copied trees keep old modification times
$(HIER)/sources.md5: FORCE
	mkdir -p $(HIER)
	md5sum $(RTL_FILES) $(SYN_DIR)/asap7_macros.sv > $@.tmp
	cmp -s $@.tmp $@ || mv $@.tmp $@
	rm -f $@.tmp

# the list of forced units, so that a change to it cuts the design again
$(HIER)/units.txt: FORCE
	mkdir -p $(HIER)
	echo $(sort $(UNITS)) > $@.tmp
	cmp -s $@.tmp $@ || mv $@.tmp $@
	rm -f $@.tmp

FORCE:

# one module per instance, then one per unique module
$(HIER)/units.mk: $(HIER)/sources.md5 $(HIER)/units.txt $(SYN_DIR)/config.mk $(SYN_DIR)/hier_elab.tcl $(SYN_DIR)/hier_split.py
	mkdir -p $(HIER)
	cd $(HIER) && ulimit -v $(SYNTH_MEMORY_KB) && HIER_TOP=$(TOP) HIER_TOP_PARAMS="$(TOP_PARAMS)" HIER_RTLIL=$(HIER)/design.rtlil \
	  $(TIME) elab_time.txt $(FLOW) run-yosys RUN_YOSYS_ARGS="-q -l $(HIER)/elab.log -c $(SYN_DIR)/hier_elab.tcl" > /dev/null
	$(TIME) $(HIER)/split_time.txt python3 $(SYN_DIR)/hier_split.py $(HIER)/design.rtlil --top $(TOP) --out $(HIER) --units $(UNIT_DIR) $(addprefix --unit ,$(UNITS))

include $(HIER)/units.mk

NETLISTS := $(foreach unit,$(HIER_UNITS),$(BUILD)/$(unit)/netlist.v)
TIMED := $(HIER_TIMED)
ifeq ($(TOP_TIMING),modules)
TIMED += $(HIER_CHILDREN_$(TOP))
endif
REPORTS := $(foreach unit,$(sort $(TIMED)),$(BUILD)/$(unit)/timing.rpt)

$(UNIT_DIR)/%.rtlil: $(HIER)/units.mk ;

.SECONDARY:

# each unit alone, the units below it black boxes
$(BUILD)/%/netlist.v: $(UNIT_DIR)/%.rtlil $(SYN_DIR)/unit_canon.tcl $(SYN_DIR)/config.mk $(SYN_DIR)/crb_dfe.sdc
	rm -rf $(BUILD)/$* && mkdir -p $(BUILD)/$*
	cd $(BUILD)/$* && ulimit -v $(SYNTH_MEMORY_KB) && $(TIME) synth_time.txt bash -c ' \
	  $(FLOW) DESIGN_NAME=$* UNIT_RTLIL=$< run-yosys RUN_YOSYS_ARGS="-c $(SYN_DIR)/unit_canon.tcl" && \
	  $(FLOW) DESIGN_NAME=$* SYNTH_HIERARCHICAL=0 do-yosys' > synth.log 2>&1
	cp $(BUILD)/$*/results/asap7/$*/base/1_2_yosys.v $@

# each unit with every unit below it linked in
.SECONDEXPANSION:
$(BUILD)/%/timing.rpt: $(BUILD)/%/netlist.v $$(foreach unit,$$(HIER_BELOW_$$*),$(BUILD)/$$(unit)/netlist.v) $(SYN_DIR)/sta_synth.tcl
	cd $(BUILD)/$* && ulimit -v $(STA_MEMORY_KB) && \
	  STA_NETLISTS="$(filter %.v,$^)" STA_TOP=$* STA_MACROS="$(HIER_MACROS)" \
	  STA_PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 STA_SDC=$(SYN_DIR)/crb_dfe.sdc \
	  $(TIME) sta_time.txt openroad -no_init -exit $(SYN_DIR)/sta_synth.tcl > timing.log 2>&1
	grep -q '^sta done$$' $(BUILD)/$*/timing.log
	mv $(BUILD)/$*/timing.log $@

# a flat timing of the whole shipped design does not fit the machine
ifeq ($(TOP_TIMING),modules)
# the children's reports name their feedthrough outputs
$(BUILD)/$(TOP)/models.v: $(foreach unit,$(HIER_CHILDREN_$(TOP)),$(BUILD)/$(unit)/netlist.v $(BUILD)/$(unit)/timing.rpt) $(SYN_DIR)/port_models.py
	python3 $(SYN_DIR)/port_models.py --out $@ \
	  $(foreach unit,$(HIER_CHILDREN_$(TOP)),--unit $(BUILD)/$(unit)/netlist.v $(BUILD)/$(unit)/timing.rpt)

$(BUILD)/$(TOP)/timing.rpt: $(BUILD)/$(TOP)/netlist.v $(BUILD)/$(TOP)/models.v $(SYN_DIR)/sta_synth.tcl
	cd $(BUILD)/$(TOP) && ulimit -v $(STA_MEMORY_KB) && \
	  STA_NETLISTS="$(filter %.v,$^)" STA_TOP=$(TOP) STA_MACROS="$(HIER_MACROS)" STA_PORT_MODELS=1 \
	  STA_PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 STA_SDC=$(SYN_DIR)/crb_dfe.sdc \
	  $(TIME) sta_time.txt openroad -no_init -exit $(SYN_DIR)/sta_synth.tcl > timing.log 2>&1
	grep -q '^sta done$$' $(BUILD)/$(TOP)/timing.log
	mv $(BUILD)/$(TOP)/timing.log $@
endif

$(BUILD)/summary_$(TOP).txt: $(NETLISTS) $(REPORTS) $(SYN_DIR)/summary.py $(SYN_DIR)/crb_dfe.sdc
	python3 $(SYN_DIR)/summary.py --hier $(HIER) --build $(BUILD) --top $(TOP) --top-timing $(TOP_TIMING) \
	  --sdc $(SYN_DIR)/crb_dfe.sdc > $@.tmp
	mv $@.tmp $@

# netlists of the units of the listed modules and of every unit below them
NETLIST_MODULES ?=
NETLIST_UNITS := $(foreach module,$(NETLIST_MODULES),$(filter $(module) $(module)__%,$(HIER_UNITS)))

.PHONY: netlists
netlists: $(foreach unit,$(NETLIST_UNITS),$(BUILD)/$(unit)/netlist.v $(foreach below,$(HIER_BELOW_$(unit)),$(BUILD)/$(below)/netlist.v))

# the revision whose units the synthesis figures were taken on
EQUIV_BASE ?= 9949c8d
EQUIV_DIR := $(abspath $(BUILD))/equiv
EQUIV_JOBS ?= 4

equiv: $(HIER)/units.mk
	rm -rf $(EQUIV_DIR)/tree $(EQUIV_DIR)/base && mkdir -p $(EQUIV_DIR)/tree
	git -C $(SYN_DIR)/.. archive $(EQUIV_BASE) rtl syn | tar -x -C $(EQUIV_DIR)/tree
	# the base is cut into the units of the tree, so that they pair by instance
	$(MAKE) --no-print-directory -C $(EQUIV_DIR)/tree/syn hier BUILD=$(EQUIV_DIR)/base UNITS="$(UNITS)" > $(EQUIV_DIR)/base.log
	python3 $(SYN_DIR)/equiv.py --old $(EQUIV_DIR)/base --new $(abspath $(BUILD)) --renames $(SYN_DIR)/equiv_renames.txt --unmatched $(SYN_DIR)/equiv_unmatched.txt \
	  --jobs $(EQUIV_JOBS) --work $(EQUIV_DIR)/work | tee $(EQUIV_DIR)/summary.txt

# layout of single units, outside CI
include $(SYN_DIR)/pnr.mk
