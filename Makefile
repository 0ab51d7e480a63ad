# Bharal-RTU checks

BUILD ?= build
TEST_OUT := $(BUILD)/test
LINT_OUT := $(BUILD)/lint
ELAB_OUT := $(BUILD)/elab
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
TEST_TIMEOUT ?= 1800
# Error at which a run ends, none when empty
TEST_ERROR_LIMIT ?= 5
# Runs (test and seed, one a line) that make coverage runs instead, as written by make coverage-plan
TEST_COVERED ?=
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_FLAGS ?= --lint-only -Wall
SLANG_FLAGS ?= -Werror
LINT_WAIVERS := rtl/lint_waivers.vlt
KNOWN_ISSUES := dv/known_issues.list

# Fragments add to these lists. A test sets <name>_F, <name>_TOP and <name>_SEEDS, and may set
# <name>_ARGS, <name>_PRE, <name>_RANDOM_INIT and <name>_TIMEOUT. A lint unit sets <name>_LINT_F
# and <name>_LINT_TOP, and may set <name>_LINT_PARAMS and <name>_LINT_BLACKBOX.
TESTS :=
LINT_UNITS :=

include tools/tools.mk
include $(wildcard dv/*/tests.mk)
include $(wildcard rtl/*/lint.mk)
-include dv/mutants/mutants.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk

# Shipped builds, linted once their file lists exist
full_LINT_F := rtl/bhr_full.f
full_LINT_TOP := bhr_top
full_LINT_PARAMS := BUILD=0
sort_LINT_F := rtl/bhr_sort.f
sort_LINT_TOP := bhr_top
sort_LINT_PARAMS := BUILD=1
SHIPPED_BUILDS := full sort
LINT_BUILDS ?= $(foreach build,$(SHIPPED_BUILDS),$(if $(wildcard $($(build)_LINT_F)),$(build)))
ABSENT_BUILDS := $(filter-out $(LINT_BUILDS),$(SHIPPED_BUILDS))
LINT_TARGETS := $(LINT_BUILDS) $(LINT_UNITS)

TAB := $(shell printf '\t')
define NEWLINE


endef

# One line per test and one per run, for the test runner
test_manifest = $(foreach test,$(TESTS),test$(TAB)$(test)$(TAB)$($(test)_F)$(TAB)$($(test)_TOP)$(TAB)$(or $($(test)_TIMEOUT),$(TEST_TIMEOUT))$(TAB)$($(test)_PRE)$(NEWLINE)$(foreach seed,$($(test)_SEEDS),run$(TAB)$(test)$(TAB)$(seed)$(TAB)$(strip $(call sim_cmd,$($(test)_F),$($(test)_TOP),$(seed),$($(test)_RANDOM_INIT),$($(test)_ARGS)))$(NEWLINE)))

.PHONY: help lint test elab clean check-tools tool-versions

help:
	@echo "make lint           Verilator -Wall and slang on every build and unit"
	@echo "make test           every test for every seed in the simulator, logs in $(TEST_OUT)"
	@echo "make test TESTS=n   only the named tests"
	@echo "make elab           latch, loop, undriven and multiple-driver checks of synthesis"
	@echo "make mutants        apply every drawn mutant to a copy and run the test that must catch it"
	@echo "make coverage       line and branch coverage of both builds under Verilator"
	@echo "make coverage-plan  list the coverage builds and runs, and the runs in $(BUILD)/coverage/covered.tsv"
	@echo "make formal         every SymbiYosys proof of dv/formal"
	@echo "make perf           the long performance measurements (the sorting target)"
	@echo "make model          run the node cache protocol models (outside CI)"
	@echo "make synth          synthesize every unit and build at the slow corner (outside CI)"
	@echo "make pnr            place and route every unit and prove each routed netlist (outside CI)"
	@echo "make pnr-<unit>     the same for one unit, such as make pnr-ctx; make pnr-eq redoes the proofs"
	@echo "make gls            one short top-level test on each synthesized netlist (outside CI)"
	@echo "make gls-reset      reset of each synthesized netlist from unknown values (outside CI)"
	@echo "make clean          remove $(BUILD)"
	@echo "make check-tools    check that every tool is on PATH"
	@echo "make tool-versions  print the versions of the tools in tools/"
	@echo "Tests: $(TESTS)"
	@echo "Lint and elab: $(LINT_TARGETS)"
	@echo "Set BUILD to move the outputs, JOBS for parallel runs, TEST_TIMEOUT for the limit in seconds."

# Lint
lint: $(addprefix lint-,$(LINT_TARGETS))
	@$(foreach build,$(ABSENT_BUILDS),echo "lint: build $(build) skipped, $($(build)_LINT_F) does not exist yet";)
	@echo "lint: $(words $(LINT_TARGETS)) builds and units passed"

lint-%:
	@mkdir -p $(LINT_OUT)
	@if [ -z "$($*_LINT_F)" ] || [ -z "$($*_LINT_TOP)" ]; then \
	  echo "lint $*: $*_LINT_F and $*_LINT_TOP must be set"; exit 1; fi
	@echo "lint $*: Verilator"
	@$(VERILATOR) $(VERILATOR_FLAGS) $(LINT_WAIVERS) -f $($*_LINT_F) --top-module $($*_LINT_TOP) \
	  $(addprefix -G,$($*_LINT_PARAMS)) > $(LINT_OUT)/$*.verilator.log 2>&1 \
	  || { cat $(LINT_OUT)/$*.verilator.log; echo "lint $*: Verilator failed"; exit 1; }
	@echo "lint $*: slang"
	@$(SLANG) $(SLANG_FLAGS) -f $($*_LINT_F) --top $($*_LINT_TOP) \
	  $(addprefix -G,$($*_LINT_PARAMS)) > $(LINT_OUT)/$*.slang.log 2>&1 \
	  || { cat $(LINT_OUT)/$*.slang.log; echo "lint $*: slang failed"; exit 1; }

# Elaboration checks
elab: $(addprefix elab-,$(LINT_TARGETS))
	@$(foreach build,$(ABSENT_BUILDS),echo "elab: build $(build) skipped, $($(build)_LINT_F) does not exist yet";)
	@echo "elab: $(words $(LINT_TARGETS)) builds and units passed"

elab-%:
	@mkdir -p $(ELAB_OUT)
	@if [ -z "$($*_LINT_F)" ] || [ -z "$($*_LINT_TOP)" ]; then \
	  echo "elab $*: $*_LINT_F and $*_LINT_TOP must be set"; exit 1; fi
	@echo "elab $*: synthesis checks"
	@$(call elab_cmd,$($*_LINT_F),$($*_LINT_TOP),$($*_LINT_PARAMS),$($*_LINT_BLACKBOX)) \
	  > $(ELAB_OUT)/$*.log 2>&1 \
	  || { cat $(ELAB_OUT)/$*.log; echo "elab $*: failed"; exit 1; }
	@warnings=$$(grep -c -E '$(ELAB_WARNING_PATTERN)' $(ELAB_OUT)/$*.log); \
	  if [ "$$warnings" -gt 0 ]; then \
	    grep -E '$(ELAB_WARNING_PATTERN)' $(ELAB_OUT)/$*.log; \
	    echo "elab $*: passed with $$warnings warnings"; fi

# Tests
test:
	$(shell mkdir -p $(TEST_OUT))
	$(file >$(TEST_OUT)/manifest.tsv,$(test_manifest))
	@$(PYTHON) dv/run_tests.py --manifest $(TEST_OUT)/manifest.tsv --known $(KNOWN_ISSUES) \
	  --reports $(SIM_REPORTS) --out $(TEST_OUT) --jobs $(JOBS) \
	  $(if $(strip $(TEST_COVERED)),--covered $(TEST_COVERED))

check-tools:
	@missing=0; \
	for tool in $(VERILATOR) $(SLANG) $(PYTHON) $(TOOL_COMMANDS); do \
	  if command -v $$tool > /dev/null; then echo "found $$tool"; \
	  else echo "missing $$tool"; missing=1; fi; \
	done; exit $$missing

tool-versions:
	@$(TOOL_VERSION_COMMANDS)
	@$(VERILATOR) --version
	@$(SLANG) --version

clean:
	rm -rf $(BUILD)
