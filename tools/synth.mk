# Synthesis and layout commands, included by tools.mk

SYNTH_OUT := $(BUILD)/syn/synth
PNR_OUT := $(BUILD)/syn/pnr
FLOW_CONFIG := $(CURDIR)/syn/config.mk
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(FLOW_CONFIG)
SYNTH_THREADS ?= $(JOBS)

# The flow's limit on a memory that is built from flops
SYNTH_MEMORY_MAX_BITS ?= 4096

# Every lint unit but the shared primitives, and the builds whose file lists exist
SYNTH_SKIP := common common_macros
SYNTH_UNITS = $(LINT_BUILDS) $(filter-out $(SYNTH_SKIP),$(LINT_UNITS))

# Units that only layout uses, with their file list and top
fp_add_SYNTH_F := dv/fp/fp_lint.f
fp_add_SYNTH_TOP := bhr_fp_add
PNR_UNIT ?= fp_add

synth_f = $(or $($(1)_SYNTH_F),$($(1)_LINT_F))
synth_top = $(or $($(1)_SYNTH_TOP),$($(1)_LINT_TOP))
synth_params = $(if $($(1)_SYNTH_F),,$($(1)_LINT_PARAMS))

# Settings that synthesis takes from the flow's platform, so that both read the same slow corner
SYNTH_FLOW_VARIABLES := WC_LIB_FILES TECH_LEF SC_LEF SET_RC_TCL DONT_USE_CELLS

# A message of the synthesis log that fails a run: an SDC line that was not applied
SYNTH_ERROR_PATTERN := ^(Warning|ERROR): \[SDC-

.PHONY: synth pnr

synth:
	@rm -f $(SYNTH_OUT)/*/summary.txt
	@status=0; $(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNITS)) || status=1; \
	  echo; echo "Slacks in ps at the slow corner: synthesis's own (FLOW-040), register to register by"; \
	  echo "its layout estimate, then worst and register to register on the netlist before repair"; \
	  printf '%-10s %-16s %7s %6s %6s %8s %8s %8s %8s %8s %7s %7s\n' unit top cells regs macros \
	    area_um2 own est_r2r net net_r2r failing fail_r2r; \
	  for unit in $(SYNTH_UNITS); do \
	    if [ -f $(SYNTH_OUT)/$$unit/summary.txt ]; then \
	      awk -v unit=$$unit '{ printf "%-10s %-16s %7s %6s %6s %8s %8s %8s %8s %8s %7s %7s\n", \
	        unit, $$1, $$2, $$3, $$4, $$5, $$11, $$6, $$7, $$8, $$9, $$10 }' \
	        $(SYNTH_OUT)/$$unit/summary.txt; \
	    else printf '%-10s failed, see %s\n' $$unit $(SYNTH_OUT)/$$unit/synth.log; fi; \
	  done; \
	  $(foreach build,$(ABSENT_BUILDS),echo "synth: build $(build) skipped, $($(build)_LINT_F) does not exist yet";) \
	  exit $$status

$(SYNTH_OUT)/flow.env: $(FLOW_CONFIG)
	@mkdir -p $(@D)
	@echo "synth: reading the slow-corner settings of the flow's platform"
	@$(FLOW_MAKE) -s $(addprefix print-,$(SYNTH_FLOW_VARIABLES)) \
	  | sed -E "s/^([A-Z_]+): (.*)$$/\1='\2'/" > $@.new
	@for name in $(SYNTH_FLOW_VARIABLES); do \
	  grep -q "^$$name='.\+'" $@.new || { echo "synth: the flow gave no $$name"; exit 1; }; done
	@mv $@.new $@

synth-%: $(SYNTH_OUT)/flow.env
	@if [ -z "$(call synth_f,$*)" ]; then echo "synth $*: no file list"; exit 1; fi
	@rm -rf $(SYNTH_OUT)/$* && mkdir -p $(SYNTH_OUT)/$*
	@echo "synth $*: $(call synth_top,$*) from $(call synth_f,$*)"
	@set -f; . $(abspath $(SYNTH_OUT))/flow.env; \
	  gatesyn tools/synth.tcl -top $(call synth_top,$*) -f $(call synth_f,$*) \
	    -sdc syn/bhr_top.sdc -out $(SYNTH_OUT)/$* -threads $(SYNTH_THREADS) -define BHR_USE_MACROS \
	    -memory_max_bits $(SYNTH_MEMORY_MAX_BITS) \
	    $(addprefix -param ,$(call synth_params,$*)) \
	    $$(for lib in $$WC_LIB_FILES; do printf -- '-lib %s ' $$lib; done) \
	    -tech_lef $$TECH_LEF -lef $$SC_LEF -rc $$SET_RC_TCL \
	    $$(for cell in $$DONT_USE_CELLS; do printf -- "-dont_use %s " "$$cell"; done) \
	    > $(SYNTH_OUT)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_OUT)/$*/synth.log; echo "synth $*: failed"; rm -f $(SYNTH_OUT)/$*/summary.txt; exit 1; }
	@if grep -E '$(SYNTH_ERROR_PATTERN)' $(SYNTH_OUT)/$*/synth.log; then \
	  echo "synth $*: failed, a constraint was not applied"; rm -f $(SYNTH_OUT)/$*/summary.txt; exit 1; fi
	@grep -E '^Note: \[FLOW-04[0-2]\]' $(SYNTH_OUT)/$*/synth.log | cut -c1-160
	@slack=$$(sed -nE 's/^Note: \[FLOW-040\].* missed by ([0-9.]+) ps.*/-\1/p; \
	    s/^Note: \[FLOW-040\].* met with ([0-9.]+) ps to spare.*/\1/p' $(SYNTH_OUT)/$*/synth.log); \
	  if [ -z "$$slack" ]; then echo "synth $*: failed, no slack in the log"; \
	    rm -f $(SYNTH_OUT)/$*/summary.txt; exit 1; fi; \
	  sed -i "s/$$/ $$slack/" $(SYNTH_OUT)/$*/summary.txt
	@echo "synth $*: passed, reports in $(SYNTH_OUT)/$*"

# Layout of one unit by the flow, with the router and the synthesized netlist
pnr: synth-$(PNR_UNIT)
	@rm -rf $(PNR_OUT)/$(PNR_UNIT) && mkdir -p $(PNR_OUT)/$(PNR_UNIT)
	@echo "pnr $(PNR_UNIT): layout of $(call synth_top,$(PNR_UNIT)), log in $(PNR_OUT)/$(PNR_UNIT)/flow.log"
	@$(FLOW_MAKE) WORK_HOME=$(abspath $(PNR_OUT)/$(PNR_UNIT)) OPENROAD_EXE=$$(command -v laypnr) \
	  NUM_CORES=$(JOBS) DESIGN_NAME=$(call synth_top,$(PNR_UNIT)) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_OUT)/$(PNR_UNIT))/$(call synth_top,$(PNR_UNIT)).v \
	  > $(PNR_OUT)/$(PNR_UNIT)/flow.log 2>&1 \
	  || { tail -30 $(PNR_OUT)/$(PNR_UNIT)/flow.log; echo "pnr $(PNR_UNIT): failed"; exit 1; }
	@reports=$(PNR_OUT)/$(PNR_UNIT)/reports/asap7/$(call synth_top,$(PNR_UNIT))/base; \
	  grep -E '^(worst slack|setup violation count|hold violation count)' $$reports/6_finish.rpt \
	    || { echo "pnr $(PNR_UNIT): failed, no timing in $$reports/6_finish.rpt"; exit 1; }; \
	  drc=$$(grep -c -i violation $$reports/5_route_drc.rpt) || true; \
	  echo "router DRC violations $$drc"; \
	  grep -q '^setup violation count 0$$' $$reports/6_finish.rpt \
	    && grep -q '^hold violation count 0$$' $$reports/6_finish.rpt && [ "$$drc" = 0 ] \
	    || { echo "pnr $(PNR_UNIT): failed, negative slack or DRC violations"; exit 1; }
	@echo "pnr $(PNR_UNIT): passed, reports in $(PNR_OUT)/$(PNR_UNIT)/reports"
