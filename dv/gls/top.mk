# the reduced top as synthesized, run by the top-level harness in Verilator

# TOP_PARAMS is not part of a split's inputs, so the reduced top keeps a synthesis folder of its own
GLS_TOP_SYN ?= $(BUILD)/syn-reduced
GLS_TOP_DIR ?= $(BUILD)/gls-top
GLS_TOP_TESTS ?= dv/gls/tests_netlist.txt
GLS_TOP_SYN_JOBS ?= 3
GLS_TOP_BLOCK_RUNS ?= 3
GLS_TOP_JOBS ?= 3
GLS_TOP_RUNS ?= 2
GLS_TOP_BLOCK_CELLS ?= 2000

GLS_TOP_PARAMS = NUM_CHAINS $(word 1,$(TB_REDUCED)) NUM_CARRIERS $(word 2,$(TB_REDUCED)) \
  NUM_STAGES $(word 3,$(TB_REDUCED)) NUM_GENERATORS $(word 4,$(TB_REDUCED)) NUM_BRANCHES $(word 5,$(TB_REDUCED))

# cell functions from the Liberty files synthesis maps to (RVT, WC)
GLS_TOP_LIBS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))
# cells.v defines the hold buffer cell as well, so its model is left out
GLS_TOP_MACRO_MODELS = $(filter-out %_ASAP7_75t_R.sv,$(MACRO_MODELS))

GLS_TOP_WARNINGS = -Wno-fatal -Wno-lint -Wno-style -Werror-WIDTHEXPAND -Werror-WIDTHTRUNC -Werror-PINMISSING
GLS_TOP_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GLS_TOP_BLOCK_VFLAGS = --cc --output-groups 0 --x-initial unique --x-assign unique $(GLS_TOP_WARNINGS)
GLS_TOP_VFLAGS = --cc --exe --build -j $(GLS_TOP_JOBS) --x-initial unique --x-assign unique $(GLS_TOP_WARNINGS) \
  -MAKEFLAGS "$(GLS_TOP_OPT)" --top-module crb_gls_top --prefix Vcrb_dfe_top -o Vtb

.PHONY: gls-top gls-top-syn gls-top-netlist gls-top-blocks gls-top-build

gls: gls-top

gls-top: $(GLS_TOP_DIR)/obj/Vtb
	dv/tb/run_tests.sh $< $(GLS_TOP_TESTS) $(GLS_TOP_DIR)/logs $(GLS_TOP_RUNS)

gls-top-build: $(GLS_TOP_DIR)/obj/Vtb

gls-top-netlist: $(GLS_TOP_DIR)/netlists.md5

gls-top-syn:
	$(MAKE) -C syn -j$(GLS_TOP_SYN_JOBS) netlists BUILD=$(abspath $(GLS_TOP_SYN)) TOP_PARAMS="$(GLS_TOP_PARAMS)" \
	  NETLIST_MODULES=crb_dfe_top

# the top unit and every unit below it, one netlist file a line, and their content
$(GLS_TOP_DIR)/netlists.md5: gls-top-syn
	mkdir -p $(@D)
	units="crb_dfe_top $$(sed -n 's/^HIER_BELOW_crb_dfe_top := //p' $(GLS_TOP_SYN)/hier/crb_dfe_top/units.mk)"; \
	  for unit in $$units; do echo $(abspath $(GLS_TOP_SYN))/$$unit/netlist.v; done > $(@D)/netlists.txt
	md5sum $$(cat $(@D)/netlists.txt) > $@.tmp
	cmp -s $@.tmp $@ || mv $@.tmp $@
	rm -f $@.tmp

# a cell without a Liberty function is left out, so a netlist that uses one fails to build
$(GLS_TOP_DIR)/cells.v:
	test $(words $(GLS_TOP_LIBS)) -eq 5
	mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/cells.log -p "read_liberty -ignore_miss_func $(GLS_TOP_LIBS); write_verilog -noattr $@.tmp"
	mv $@.tmp $@

# A single Verilator run of 2.7 million cells takes far more memory than the machine has, so every
# unit of GLS_TOP_BLOCK_CELLS cells or more is verilated on its own into a library (--lib-create),
# the blocks below it first, and the top links them.
$(GLS_TOP_DIR)/blocks.dep: $(GLS_TOP_DIR)/netlists.md5 dv/gls/top_blocks.py
	$(PYTHON) dv/gls/top_blocks.py $(GLS_TOP_SYN)/hier/crb_dfe_top/units.json --syn $(GLS_TOP_SYN) --out $(@D) \
	  --block-cells $(GLS_TOP_BLOCK_CELLS)

gls-top-blocks: $(GLS_TOP_DIR)/blocks.dep $(GLS_TOP_DIR)/cells.v
	$(MAKE) -f dv/gls/blocks.mk -j$(GLS_TOP_BLOCK_RUNS) GLS_TOP_DIR=$(abspath $(GLS_TOP_DIR)) GLS_VERILATOR=$(TB_VERILATOR) \
	  GLS_VFLAGS='$(GLS_TOP_BLOCK_VFLAGS)' GLS_OPT='$(GLS_TOP_OPT)' GLS_MACRO_MODELS="$(abspath $(GLS_TOP_MACRO_MODELS))"

$(GLS_TOP_DIR)/blocks.stamp: gls-top-blocks
	if [ ! -e $@ ] || [ -n "$$(find $(GLS_TOP_DIR)/blocks -maxdepth 1 -name '*.done' -newer $@)" ]; then touch $@; fi

$(GLS_TOP_DIR)/obj/Vtb: $(GLS_TOP_DIR)/blocks.stamp dv/gls/crb_gls_top.sv $(TB_SOURCES) $(wildcard dv/tb/*.h dv/model/*.h)
	mkdir -p $(@D)
	/usr/bin/time -v -o $(GLS_TOP_DIR)/build_time.txt $(TB_VERILATOR) $(GLS_TOP_VFLAGS) -Mdir $(@D) \
	  $(call tb_params,$(word 1,$(TB_REDUCED)),$(word 2,$(TB_REDUCED)),$(word 3,$(TB_REDUCED)),$(word 4,$(TB_REDUCED)),$(word 5,$(TB_REDUCED))) \
	  rtl/pkg/crb_pkg.sv dv/gls/crb_gls_top.sv $(GLS_TOP_DIR)/cells.v $(GLS_TOP_MACRO_MODELS) $$(cat $(GLS_TOP_DIR)/top_wrappers.txt) \
	  -y $(GLS_TOP_DIR)/netlist $(TB_SOURCES) $$(cat $(GLS_TOP_DIR)/libraries.txt) \
	  > $(GLS_TOP_DIR)/build.log 2>&1 || (tail -40 $(GLS_TOP_DIR)/build.log; exit 1)
