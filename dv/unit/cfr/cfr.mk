CFR_BUILD := $(BUILD)/cfr
CFR_RTL := rtl/pkg/crb_pkg.sv rtl/pkg/crb_rsqrt_seed_pkg.sv $(wildcard rtl/common/*.sv) -F rtl/cfr/crb_cfr.f
CFR_VFLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique -Wno-fatal \
  -O2 -j $(or $(JOBS),2) $(VERILATOR_CXX) -CFLAGS "-std=c++17 -I$(abspath dv/model)"
CFR_PULSE := dv/tests/cases/cfr_pulse_2x100.hex
CFR_POINT := dv/tests/cases/cfr_operating_point.json
CFR_KNOWN := dv/tests/known_issues.txt
CFR_BUILD_FAILED := 0 passed, 1 failed

.PHONY: cfr-unit cfr-unit-build cfr-target cfr-bound cfr-sweep

CFR_UNIT_DEPS := dv/unit/cfr/tb_cfr.cpp dv/unit/cfr/crb_cfr_tb_top.sv dv/model/crb_model_cfr.cpp \
  dv/model/crb_model_cfr.h $(wildcard rtl/cfr/*.sv) rtl/pkg/crb_pkg.sv rtl/pkg/crb_rsqrt_seed_pkg.sv $(RAM_DEPS)

# stage 0 at the shipped size, and the last stage with two generators and the output clip
CFR_STAGE_8 := 0
CFR_STAGE_2 := 2
CFR_CLIP_8 := 0
CFR_CLIP_2 := 1

$(CFR_BUILD)/unit_g8/Vcrb_cfr_tb_top $(CFR_BUILD)/unit_g2/Vcrb_cfr_tb_top: $(CFR_BUILD)/unit_g%/Vcrb_cfr_tb_top: $(CFR_UNIT_DEPS)
	mkdir -p $(@D)
	$(if $(COVERAGE),$(call cov_bind,crb_cfr_tb_top,$(@D)))
	$(VERILATOR) $(CFR_VFLAGS) -Mdir $(@D) --top-module crb_cfr_tb_top -GNUM_GENERATORS=$* -GSTAGE=$(CFR_STAGE_$*) -GCLIP=$(CFR_CLIP_$*) \
	  $(CFR_RTL) $(RAM_VFLAGS) dv/unit/cfr/crb_cfr_tb_top.sv \
	  $(abspath dv/unit/cfr/tb_cfr.cpp) $(abspath dv/model/crb_model_cfr.cpp) $(if $(COVERAGE),$(COV_VFLAGS_ADD) $(COV_HOOK_SV) $(@D)/coverage_bind.sv $(COV_HOOK_CPP)) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

cfr-unit-build: $(CFR_BUILD)/unit_g8/Vcrb_cfr_tb_top $(CFR_BUILD)/unit_g2/Vcrb_cfr_tb_top

# a build error still leaves a result line, so the suite never passes silently
cfr-unit:
	@mkdir -p $(CFR_BUILD)
	@if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cfr-unit-build; then \
	  echo "cfr-unit: build failed"; \
	  $(if $(RESULT_FILE),echo "$(CFR_BUILD_FAILED)" > $(RESULT_FILE);) exit 1; fi
	@$(PYTHON) dv/scripts/gen_ofdm.py --out $(CFR_BUILD)/ofdm --slots 1 > /dev/null || echo "cfr-unit: no OFDM stimulus"
	@status=0; \
	for size in 8 2; do \
	  rm -f $(CFR_BUILD)/unit_g$$size/result.txt; \
	  stage=$$( [ $$size = 8 ] && echo $(CFR_STAGE_8) || echo $(CFR_STAGE_2) ); \
	  clip=$$( [ $$size = 8 ] && echo $(CFR_CLIP_8) || echo $(CFR_CLIP_2) ); \
	  $(CFR_BUILD)/unit_g$$size/Vcrb_cfr_tb_top +verilator+rand+reset+2 --generators $$size --stage $$stage --clip $$clip \
	    $$( [ $$size = 8 ] || echo "--suffix _g$$size" ) --pulse $(CFR_PULSE) --known-issues $(CFR_KNOWN) \
	    --stimulus $(CFR_BUILD)/ofdm/stimulus.bin \
	    --result-file $(CFR_BUILD)/unit_g$$size/result.txt || status=1; \
	  [ -s $(CFR_BUILD)/unit_g$$size/result.txt ] || { echo "0 passed, 1 failed" > $(CFR_BUILD)/unit_g$$size/result.txt; status=1; }; \
	done; \
	line=$$(cat $(CFR_BUILD)/unit_g8/result.txt $(CFR_BUILD)/unit_g2/result.txt | \
	  awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3 } END { printf "%d passed, %d failed", p, f }'); \
	echo "cfr-unit: $$line"; \
	$(if $(RESULT_FILE),echo "$$line" > $(RESULT_FILE);) \
	exit $$status

$(CFR_BUILD)/target/Vcrb_cfr_target_top: dv/unit/cfr/tb_cfr_target.cpp dv/unit/cfr/crb_cfr_target_top.sv \
    dv/model/crb_model_cfr.cpp dv/model/crb_model_cfr.h $(wildcard rtl/cfr/*.sv) rtl/pkg/crb_pkg.sv rtl/pkg/crb_rsqrt_seed_pkg.sv
	mkdir -p $(CFR_BUILD)/target
	$(VERILATOR) $(CFR_VFLAGS) -Mdir $(CFR_BUILD)/target --top-module crb_cfr_target_top \
	  $(CFR_RTL) dv/unit/cfr/crb_cfr_target_top.sv \
	  $(abspath dv/unit/cfr/tb_cfr_target.cpp) $(abspath dv/model/crb_model_cfr.cpp) \
	  > $(CFR_BUILD)/target/build.log 2>&1 || { tail -30 $(CFR_BUILD)/target/build.log; exit 1; }

$(CFR_BUILD)/crb_float_cfr_run: dv/model/crb_float_cfr.cpp dv/model/crb_float_cfr.h dv/model/crb_float_cfr_run.cpp
	mkdir -p $(CFR_BUILD)
	$(CXX) -O2 -std=c++17 -o $@ dv/model/crb_float_cfr.cpp dv/model/crb_float_cfr_run.cpp

cfr-target: $(CFR_BUILD)/target/Vcrb_cfr_target_top $(CFR_BUILD)/crb_float_cfr_run
	$(PYTHON) dv/scripts/cfr_target.py --point $(CFR_POINT) --rtl $(CFR_BUILD)/target/Vcrb_cfr_target_top \
	  --twin $(CFR_BUILD)/crb_float_cfr_run --work $(CFR_BUILD)/target/run --known-issues $(CFR_KNOWN) \
	  $(if $(RESULT_FILE),--result-file $(RESULT_FILE))

# the output invariant and bound over four times the cfr-target length, on three more seeds
CFR_BOUND_SEEDS := 1 2 3
CFR_BOUND_SLOTS := 8

cfr-bound: $(CFR_BUILD)/target/Vcrb_cfr_target_top $(CFR_BUILD)/crb_float_cfr_run
	@passed=0; failed=0; \
	for seed in $(CFR_BOUND_SEEDS); do \
	  if $(PYTHON) dv/scripts/cfr_target.py --point $(CFR_POINT) --rtl $(CFR_BUILD)/target/Vcrb_cfr_target_top \
	      --twin $(CFR_BUILD)/crb_float_cfr_run --work $(CFR_BUILD)/bound/seed_$$seed --bound-only \
	      --seed $$seed --slots $(CFR_BOUND_SLOTS); then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	line="$$passed passed, $$failed failed"; \
	echo "cfr-bound: $$line"; \
	$(if $(RESULT_FILE),echo "$$line" > $(RESULT_FILE);) \
	[ $$failed -eq 0 ]

# the sweep that chose the operating point, the ACLR trade-off and the in-band references, outside CI
# because it needs about six minutes on one core
cfr-sweep: $(CFR_BUILD)/crb_float_cfr_run
	$(PYTHON) dv/scripts/gen_ofdm.py --out $(CFR_BUILD)/sweep >/dev/null
	$(PYTHON) dv/scripts/cfr_sweep.py --tool $(CFR_BUILD)/crb_float_cfr_run --stimulus-dir $(CFR_BUILD)/sweep \
	  --work $(CFR_BUILD)/sweep/points --last-db 7.41,7.43,7.45,7.47 --step-db 0,0.05,0.1 --first-extra-db 0,0.4 \
	  --windows 8,16 --betas 3 --bw-scales 1.0,1.01 --out-weights 10,25,30 --generators 8,0 \
	  --trade-off-weights 3.5,4,4.5,5,6,7,8,10,12,14,16,18 --reference --jobs $(or $(JOBS),3)

# the unit benches again with CRB_ASAP7_MACROS and the macro models, in a build folder of their own
.PHONY: cfr-unit-macros

cfr-unit-macros:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cfr-unit CFR_BUILD=$(BUILD)/cfr_macros RAM_VFLAGS="$(MACRO_VFLAGS)"
