# Line and branch coverage of the RTL under Verilator

COVERAGE_OUT = $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_ENFORCE ?= 0

# One line per test: name, file list, top, seeds, time-out, arguments, pre-step, random-state modules
coverage_manifest = $(foreach test,$(TESTS),test$(TAB)$(test)$(TAB)$($(test)_F)$(TAB)$($(test)_TOP)$(TAB)$($(test)_SEEDS)$(TAB)$(or $($(test)_TIMEOUT),$(TEST_TIMEOUT))$(TAB)$($(test)_ARGS)$(TAB)$($(test)_PRE)$(TAB)$($(test)_RANDOM_INIT)$(NEWLINE))

.PHONY: coverage coverage-manifest

# Declare the tests again with BUILD moved, so that every pre-step writes below the coverage folder
coverage:
	@mkdir -p $(COVERAGE_OUT)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) BUILD=$(COVERAGE_OUT)/work \
	  coverage-manifest
	@$(PYTHON) dv/coverage/coverage.py --manifest $(COVERAGE_OUT)/work/manifest.tsv \
	  --known $(KNOWN_ISSUES) --exclusions $(COVERAGE_EXCLUSIONS) --out $(COVERAGE_OUT) \
	  --jobs $(JOBS) $(if $(filter 1,$(COVERAGE_ENFORCE)),--enforce)

coverage-manifest:
	$(shell mkdir -p $(BUILD))
	$(file >$(BUILD)/manifest.tsv,$(coverage_manifest))
	@echo "coverage: $(words $(TESTS)) tests declared"
