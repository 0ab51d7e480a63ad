# Mutation testing

ifndef MUTANTS_MK
MUTANTS_MK := 1

MUTANT_OUT := $(BUILD)/mutants
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_TIMEOUT ?= 300

# One line per test: name, file list, top, parameters and seeds
mutant_tests = $(foreach test,$(TESTS),$(test)$(TAB)$($(test)_F)$(TAB)$($(test)_TOP)$(TAB)$(strip \
  $(filter -G%,$($(test)_ARGS)))$(TAB)$(strip $($(test)_SEEDS))$(NEWLINE))

.PHONY: mutants mutants-tests

mutants-tests:
	$(shell mkdir -p $(MUTANT_OUT))
	$(file >$(MUTANT_OUT)/tests.tsv,$(mutant_tests))
	@echo "mutants: $(words $(TESTS)) tests listed in $(MUTANT_OUT)/tests.tsv"

mutants: mutants-tests
	@$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --tests $(MUTANT_OUT)/tests.tsv \
	  --out $(MUTANT_OUT) --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --slang "$(SLANG)"

endif
