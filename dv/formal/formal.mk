BUILD ?= build

FORMAL_BUILD = $(BUILD)/formal

# checks run side by side within a suite, every core unless set
FORMAL_JOBS ?=

.PHONY: formal-counter

# saturating counter at the shipped width, k-induction, with two deliberate mutants that must fail
formal-counter:
	TMPDIR=/tmp python3 dv/formal/counter/run_counter.py --build $(FORMAL_BUILD)/counter \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE))

.PHONY: formal-dpd-bank

# DPD LUT bank ownership at one and two branches, k-induction, with three deliberate mutants
formal-dpd-bank:
	TMPDIR=/tmp python3 dv/formal/run_formal.py --proof dpd_bank --build $(FORMAL_BUILD)/dpd_bank $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE))

.PHONY: formal-adapt-own formal-axi-mem

# engine LUT ownership at two chains with the synthesizer's contract, abc pdr, four mutants
formal-adapt-own:
	TMPDIR=/tmp python3 dv/formal/run_formal.py --proof adapt_own --build $(FORMAL_BUILD)/adapt_own $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE))

# AXI memory port order and fairness with fixed-latency units, abc pdr and a bounded read order
formal-axi-mem:
	TMPDIR=/tmp python3 dv/formal/run_formal.py --proof axi_mem --build $(FORMAL_BUILD)/axi_mem $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE))

.PHONY: formal-band-split

# band splitter halves adding up to the delayed sample at one and two lanes, k-induction, two mutants
formal-band-split:
	TMPDIR=/tmp python3 dv/formal/run_formal.py --proof band_split --build $(FORMAL_BUILD)/band_split \
	  --jobs $(or $(FORMAL_JOBS),$(JOBS),2) $(if $(RESULT_FILE),--result-file $(RESULT_FILE))
