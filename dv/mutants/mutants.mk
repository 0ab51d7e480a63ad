# Mutation testing

ifndef MUTANTS_MK
MUTANTS_MK := 1

MUTANT_OUT := $(BUILD)/mutants
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_TIMEOUT ?= 900
# Rows to run, every row when empty
MUTANT_IDS ?=
# Results of an earlier make test of the same sources, whose passing runs the baseline skips
MUTANT_PASSED ?=
# Proofs of the equivalent rows, each taken while the sources it read are unchanged
MUTANT_RECORD := dv/mutants/proofs.tsv
# Killing run of each row in an earlier run, copied from $(MUTANT_OUT)/kills.tsv
MUTANT_KILLS := dv/mutants/kills.tsv

# One line per test: name, file list, top, parameters (-G NAME=VALUE joined up) and seeds
mutant_tests = $(foreach test,$(TESTS),$(test)$(TAB)$($(test)_F)$(TAB)$($(test)_TOP)$(TAB)$(strip \
  $(filter -G%,$(subst -G ,-G,$($(test)_ARGS))))$(TAB)$(strip $($(test)_SEEDS))$(NEWLINE))

.PHONY: mutants mutants-tests mutants-record

mutants-tests:
	$(shell mkdir -p $(MUTANT_OUT))
	$(file >$(MUTANT_OUT)/tests.tsv,$(mutant_tests))
	@echo "mutants: $(words $(TESTS)) tests listed in $(MUTANT_OUT)/tests.tsv"

# Find the equivalence checker's settings, or leave the proofs to the open provers
define mutant_checker
checker=''; versions=''; \
if [ -n '$(value mutant_eq_cmd)' ]; then \
  if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(MUTANT_EQ_ENV) \
      > $(MUTANT_OUT)/checker_settings.log 2>&1; then \
    checker='$(call mutant_eq_cmd,{folder},{top},{sources})'; \
    versions="$$( { $(MUTANT_EQ_VERSIONS); } 2>&1 )"; \
  else \
    echo "mutants: the equivalence checker's settings could not be read, see" \
      "$(MUTANT_OUT)/checker_settings.log, so the open provers decide every proof"; \
  fi; \
fi
endef

# A mutant's build is the simulator's own elaboration of the test bench, from the tool include:
# $(call sim_elab_cmd,FILE_LIST,TOP,PARAMETERS)
mutants: mutants-tests
	@if [ -z '$(value sim_elab_cmd)' ]; then \
	  echo "mutants: the tool include defines no sim_elab_cmd, so no mutant build can be checked"; \
	  echo "0 passed, 1 failed"; exit 1; fi
	@$(mutant_checker); \
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --tests $(MUTANT_OUT)/tests.tsv \
	  --out $(MUTANT_OUT) --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS)) --known $(KNOWN_ISSUES) \
	  $(if $(strip $(MUTANT_PASSED)),--passed $(foreach file,$(MUTANT_PASSED),'$(file)')) --record $(MUTANT_RECORD) \
	  --kills $(MUTANT_KILLS) --elab '$(call sim_elab_cmd,{file_list},{top},{params})' $${checker:+--checker "$$checker"} \
	  $${checker:+--proof-inputs $(MUTANT_EQ_INPUTS) --checker-versions "$$versions"}

# Prove every equivalent row, or those of MUTANT_IDS, and write the passing proofs to the record
mutants-record:
	@mkdir -p $(MUTANT_OUT)
	@$(mutant_checker); \
	$(PYTHON) dv/mutants/prove.py --table $(MUTANT_TABLE) --out $(MUTANT_OUT)/prove \
	  $(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS)) --record $(MUTANT_RECORD) \
	  $${checker:+--checker "$$checker" --inputs $(MUTANT_EQ_INPUTS) --versions "$$versions"}

endif
