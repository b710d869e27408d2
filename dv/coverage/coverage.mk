BUILD ?= build
PYTHON ?= python3

# suites whose builds carry coverage; make test gives each its own data folder
COV_SUITES := oc-unit dpd-unit band-unit accum-unit solver-unit cfr-unit tb-test stats-test \
  cfr-unit-macros dpd-unit-macros accum-unit-macros solver-unit-macros ram-unit-macros tb-test-macros

# additions to the build lines of those benches
COV_VFLAGS_ADD := --coverage-line --coverage-user --output-split-cfuncs 1000
COV_HOOK_SV := dv/coverage/crb_coverage_dump.sv
COV_HOOK_CPP := $(abspath dv/coverage/crb_coverage_dump.cpp)
COV_HOOK := dv/coverage/crb_coverage_dump.sv dv/coverage/crb_coverage_dump.cpp

# the hook is bound into the bench top, so the benches stay as they are; the
# second argument names the build folder where the recipe's target is not in it
cov_bind = echo "bind $(1) crb_coverage_dump u_coverage_dump ();" > $(or $(2),$(@D))/coverage_bind.sv

COV_WORK = $(BUILD)/coverage

.PHONY: coverage

# the report only, over the data that make test left
coverage: test
	rm -rf $(COV_WORK)
	mkdir -p $(COV_WORK)
	$(PYTHON) dv/coverage/coverage_report.py --data $(RESULTS)/coverage --runs $(RESULTS) --suites "$(COV_SUITES)" \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst --known-issues dv/tests/known_issues.txt \
	  --work $(COV_WORK) $(if $(RESULT_FILE),--result-file $(RESULT_FILE))
