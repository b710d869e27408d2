# one Verilator library per block, the blocks below it first, called from top.mk
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

include $(GLS_TOP_DIR)/blocks.dep

BLOCK_DIR := $(GLS_TOP_DIR)/blocks

.PHONY: all
all: $(foreach block,$(GLS_TOP_BLOCKS),$(BLOCK_DIR)/$(block).done)

# the C++ is compiled by a make below this one, so that it shares the job slots
.SECONDEXPANSION:
$(BLOCK_DIR)/%.done: $$(foreach block,$$(GLS_TOP_BELOW_$$*),$(BLOCK_DIR)/$$(block).done) $(GLS_TOP_DIR)/blocks.dep \
  $(GLS_TOP_DIR)/cells.v
	rm -rf $(BLOCK_DIR)/$* && mkdir -p $(BLOCK_DIR)/$*
	/usr/bin/time -v -o $(BLOCK_DIR)/$*/time.txt $(GLS_VERILATOR) $(GLS_VFLAGS) --lib-create $* --top-module $* -Mdir $(BLOCK_DIR)/$* \
	  $(GLS_TOP_DIR)/netlist/$*.v $(GLS_TOP_DIR)/cells.v $(GLS_MACRO_MODELS) $(foreach block,$(GLS_TOP_BELOW_$*),$(BLOCK_DIR)/$(block)/$(block).sv) \
	  -y $(GLS_TOP_DIR)/netlist > $(BLOCK_DIR)/$*/build.log 2>&1 || (tail -20 $(BLOCK_DIR)/$*/build.log; exit 1)
	/usr/bin/time -v -o $(BLOCK_DIR)/$*/compile_time.txt $(MAKE) -C $(BLOCK_DIR)/$* -f V$*.mk lib$*.a $(GLS_OPT) \
	  >> $(BLOCK_DIR)/$*/build.log 2>&1 || (tail -20 $(BLOCK_DIR)/$*/build.log; exit 1)
	touch $@
