# Line and branch coverage of the RTL under Verilator

COVERAGE_OUT = $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_ENFORCE ?= 0

# Tests not run, by name prefix. The formal_* tests rerun unit benches with proof checkers bound in,
# so they add no design code. Tests without a design module, and a test that repeats another's bench
# and arguments with another seed, are left out by coverage.py itself.
COVERAGE_SKIP ?= formal_

# One line per test: name, file list, top, seeds, time-out, arguments, pre-step, random-state modules
coverage_manifest = $(foreach test,$(TESTS),test$(TAB)$(test)$(TAB)$($(test)_F)$(TAB)$($(test)_TOP)$(TAB)$($(test)_SEEDS)$(TAB)$(or $($(test)_TIMEOUT),$(TEST_TIMEOUT))$(TAB)$($(test)_ARGS)$(TAB)$($(test)_PRE)$(TAB)$($(test)_RANDOM_INIT)$(NEWLINE))

.PHONY: coverage coverage-plan coverage-report coverage-annotate coverage-manifest

# Plan the builds and runs, with the tests declared again under a moved BUILD so that every pre-step
# writes below the coverage folder. The plan lists the runs in covered.tsv, which make test can leave
# out through TEST_COVERED.
coverage-plan:
	@mkdir -p $(COVERAGE_OUT)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) BUILD=$(COVERAGE_OUT)/work \
	  coverage-manifest
	@$(PYTHON) dv/coverage/coverage.py plan --manifest $(COVERAGE_OUT)/work/manifest.tsv \
	  --out $(COVERAGE_OUT) --skip '$(COVERAGE_SKIP)'

# Make builds each Verilator model once, and again only when one of its sources changed, and runs each
# test when its model is built. The report fails for a failed build or run.
coverage: coverage-plan
	@rm -rf $(COVERAGE_OUT)/data $(COVERAGE_OUT)/runs/*/ && mkdir -p $(COVERAGE_OUT)/data
	-@$(MAKE) --no-print-directory -k -j $(JOBS) -f $(COVERAGE_OUT)/runs.mk PYTHON='$(PYTHON)' \
	  KNOWN=$(KNOWN_ISSUES)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report

# Report the data of the last run again, for instance after a change of the exclusions
coverage-report:
	@$(PYTHON) dv/coverage/coverage.py report --out $(COVERAGE_OUT) --known $(KNOWN_ISSUES) \
	  --exclusions $(COVERAGE_EXCLUSIONS) $(if $(filter 1,$(COVERAGE_ENFORCE)),--enforce)

# Annotate the sources with the count of every point of the last run, both builds summed
coverage-annotate:
	verilator_coverage --annotate $(COVERAGE_OUT)/annotated --annotate-min 1 \
	  $(COVERAGE_OUT)/merged_full.dat $(COVERAGE_OUT)/merged_sort.dat

coverage-manifest:
	$(shell mkdir -p $(BUILD))
	$(file >$(BUILD)/manifest.tsv,$(coverage_manifest))
	@echo "coverage: $(words $(TESTS)) tests declared"
