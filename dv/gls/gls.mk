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

include dv/gls/top.mk

# the reduced top's netlist from X through reset and the first clocks of a register read, a
# memory read and a carrier beat, with the same checks run on the RTL first
GLS_X_DIR ?= $(BUILD)/gls-top-x
GLS_X_MEMORY_GB ?= 9
# Icarus needs about 9 KB per cell to compile, so the whole netlist (2.7 million cells) does not
# fit in 9 GB. Each run replaces the units it leaves out with stubs that drive X, and every unit
# is simulated in one of the runs. Chain 1 is the same netlist as chain 0.
GLS_X_RUNS ?= transmit=crb_corr_accum,crb_align,crb_solver,crb_lut_synth,g_chain[1].u_chain \
  engine=crb_tx_chain,crb_corr_accum \
  accumulator=crb_tx_chain,crb_align,crb_solver,crb_lut_synth,crb_stats,crb_protect

.PHONY: gls-top-x
gls: gls-top-x

gls-top-x: gls-top-syn
	$(PYTHON) dv/gls/gls_top_x.py --syn $(GLS_TOP_SYN) --params $(GLS_TOP_PARAMS) --work $(GLS_X_DIR) --rtl \
	  --run $(foreach run,$(GLS_X_RUNS),'$(run)') --jobs 2 --memory-gb $(GLS_X_MEMORY_GB) --iverilog $(IVERILOG) --vvp $(VVP)
