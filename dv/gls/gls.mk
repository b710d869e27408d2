GLS_MODULES ?= crb_protect crb_out_cond crb_timing crb_dac_port crb_axi_mem crb_adapt_seq crb_regs_adapt
GLS_CLOCKS ?= 20000
# Icarus takes 0.1 to 0.5 s per clock on these two, so they get fewer clocks
GLS_UNIT_CLOCKS ?= crb_protect=3000 crb_out_cond=3000
GLS_UNITS ?= 3
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gls

# netlists of the listed units from X against their RTL, outside CI
gls:
	$(MAKE) -C syn -j2 netlists BUILD=$(abspath $(BUILD))/syn NETLIST_MODULES="$(GLS_MODULES)"
	$(PYTHON) dv/gls/gls.py $(GLS_MODULES) --syn $(BUILD)/syn --work $(BUILD)/gls --clocks $(GLS_CLOCKS) \
	  --unit-clocks $(GLS_UNIT_CLOCKS) \
	  --units $(GLS_UNITS) --jobs 2 --iverilog $(IVERILOG) --vvp $(VVP) $(if $(RESULT_FILE),--result-file $(RESULT_FILE))
