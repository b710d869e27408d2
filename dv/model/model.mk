MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CXX ?= g++
PYTHON ?= python3
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
MODEL_SRCS := $(wildcard $(MODEL_DIR)/crb_model_*.cpp) $(MODEL_DIR)/crb_float_cfr.cpp
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)

.PHONY: model-test

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS)

model-test: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model --work $(MODEL_BUILD) --spectrum dv/scripts/duc_spectrum.py \
	  --band-package rtl/dpd/crb_band_coef_pkg.sv \
	  $(if $(RESULT_FILE),--result $(RESULT_FILE))

# upconverter spectrum of the RTL's DAC output, one tone carrier
DUC_CAPTURE := $(MODEL_BUILD)/dac_capture.txt

.PHONY: duc-spectrum

duc-spectrum: $(TB_REDUCED_DEP)
	mkdir -p $(MODEL_BUILD)
	rm -f $(DUC_CAPTURE)
	status=0; \
	$(TB_DIR)/reduced/Vtb +test=duc_spectrum +seed=1 +capture=$(abspath $(DUC_CAPTURE)) \
	  +verilator+rand+reset+2 > $(MODEL_BUILD)/duc_spectrum_tb.log 2>&1 || status=1; \
	grep -m1 '^RESULT' $(MODEL_BUILD)/duc_spectrum_tb.log || { echo "duc_spectrum: no RESULT line"; status=1; }; \
	$(PYTHON) dv/scripts/duc_spectrum.py $(DUC_CAPTURE) --expect-hz 70.1e6 || status=1; \
	result_file='$(RESULT_FILE)'; \
	if [ -n "$$result_file" ]; then echo "$$(( 1 - status )) passed, $$status failed" > "$$result_file"; fi; \
	exit $$status
