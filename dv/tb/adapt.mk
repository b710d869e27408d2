ADAPT_WORK := $(BUILD)/adapt_target
ADAPT_PULSE := dv/tests/cases/cfr_pulse_2x100.hex

# seed, PA model and known-issues name of one closed-loop run
adapt_run = $(PYTHON) dv/scripts/adapt_target.py --tb $(TB_DIR)/shipped/Vtb --work $(1) --pulse $(ADAPT_PULSE) \
  --seed $(2) --pa $(3) --target-name $(4) --known-issues dv/tests/known_issues.txt \
  $(if $(RESULT_FILE),--result-file $(RESULT_FILE))

.PHONY: adapt-target adapt-target-seed2 adapt-target-wiener

# closed-loop linearization and iteration clocks on the shipped build, every chain
adapt-target: $(TB_SHIPPED_DEP)
	$(call adapt_run,$(ADAPT_WORK),1,polynomial,adapt-linearization)

# the same on the carrier data of a second seed
adapt-target-seed2: $(TB_SHIPPED_DEP)
	$(call adapt_run,$(ADAPT_WORK)_seed2,2,polynomial,adapt-linearization-seed2)

# the same through the Wiener-Hammerstein PA model
adapt-target-wiener: $(TB_SHIPPED_DEP)
	$(call adapt_run,$(ADAPT_WORK)_wiener,1,wiener,adapt-linearization-wiener)
