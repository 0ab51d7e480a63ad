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

synth_f = $(or $($(1)_SYNTH_F),$($(1)_LINT_F))
synth_top = $(or $($(1)_SYNTH_TOP),$($(1)_LINT_TOP))
synth_params = $(if $($(1)_SYNTH_F),,$($(1)_LINT_PARAMS))
SYNTH_DEFINES := BHR_USE_MACROS

# Hash of the file list, sources, includes, parameters and defines that synthesis of a unit reads, which
# the netlist runs compare with the tree: $(call rtl_hash_cmd,UNIT) followed by -o FILE or --check FILE
rtl_hash_cmd = $(PYTHON) syn/rtl_hash.py --top $(call synth_top,$(1)) -f $(call synth_f,$(1)) \
  $(addprefix -G ,$(call synth_params,$(1))) $(addprefix -D ,$(SYNTH_DEFINES))

# Layout parameters: the lint parameters, of which a reduced size in <unit>_PNR_PARAMS takes the place
param_name = $(firstword $(subst =, ,$(1)))
pnr_params = $(foreach param,$(call synth_params,$(1)),$(if $(filter $(call param_name,$(param))=%,$($(1)_PNR_PARAMS)),,$(param))) $($(1)_PNR_PARAMS)

# Settings that synthesis takes from the flow's platform, so that both read the same slow corner
SYNTH_FLOW_VARIABLES := WC_LIB_FILES TECH_LEF SC_LEF SET_RC_TCL DONT_USE_CELLS

# A message of the synthesis log that fails a run: an SDC line that was not applied
SYNTH_ERROR_PATTERN := ^(Warning|ERROR): \[SDC-

.PHONY: synth pnr pnr-eq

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

# Write the settings through a file of this run's own, because layouts that start together may both
# find them out of date
$(SYNTH_OUT)/flow.env: $(FLOW_CONFIG)
	@mkdir -p $(@D)
	@echo "synth: reading the slow-corner settings of the flow's platform"
	@new=$@.$$$$; $(FLOW_MAKE) -s $(addprefix print-,$(SYNTH_FLOW_VARIABLES)) \
	  | sed -E "s/^([A-Z_]+): (.*)$$/\1='\2'/" > $$new; \
	  for name in $(SYNTH_FLOW_VARIABLES); do \
	    grep -q "^$$name='.\+'" $$new || { echo "synth: the flow gave no $$name"; rm -f $$new; exit 1; }; \
	  done; \
	  mv $$new $@

synth-%: $(SYNTH_OUT)/flow.env
	@if [ -z "$(call synth_f,$*)" ]; then echo "synth $*: no file list"; exit 1; fi
	@rm -rf $(SYNTH_OUT)/$* && mkdir -p $(SYNTH_OUT)/$*
	@echo "synth $*: $(call synth_top,$*) from $(call synth_f,$*)"
	@$(call rtl_hash_cmd,$*) -o $(SYNTH_OUT)/$*/rtl.sha256.new \
	  || { echo "synth $*: failed, the RTL could not be hashed"; exit 1; }
	@set -f; . $(abspath $(SYNTH_OUT))/flow.env; \
	  gatesyn tools/synth.tcl -top $(call synth_top,$*) -f $(call synth_f,$*) \
	    -sdc syn/bhr_top.sdc -out $(SYNTH_OUT)/$* -threads $(SYNTH_THREADS) \
	    $(addprefix -define ,$(SYNTH_DEFINES)) \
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
	@mv $(SYNTH_OUT)/$*/rtl.sha256.new $(SYNTH_OUT)/$*/rtl.sha256
	@echo "synth $*: passed, reports in $(SYNTH_OUT)/$*"

# Layout of every lint unit but the shared primitives, the FP32 library and the bin manager's formal size,
# two at a time on four cores each, then the equivalence of each routed netlist with its RTL. The longest
# layouts start first.
PNR_SKIP := common common_macros fp bin_small
PNR_FIRST := bin_sort sched
PNR_UNITS ?= $(PNR_FIRST) $(filter-out $(PNR_SKIP) $(PNR_FIRST),$(LINT_UNITS))
PNR_JOBS ?= 2
PNR_CORES ?= 4
PNR_THREADS ?= 4
EQ_THREADS ?= 4
EQ_WALL_S ?= 3600
PNR_SUMMARY := $(PYTHON) syn/pnr_summary.py

pnr_home = $(abspath $(PNR_OUT)/$(1))
pnr_flow = $(FLOW_MAKE) -j1 WORK_HOME=$(call pnr_home,$(1)) FLOW_VARIANT=$(1) \
  DESIGN_NAME=$(call synth_top,$(1)) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(call pnr_home,$(1))/synth/$(call synth_top,$(1)).v

pnr: $(SYNTH_OUT)/flow.env
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	  echo; $(PNR_SUMMARY) --build $(PNR_OUT) $(foreach unit,$(PNR_UNITS),$(unit):$(call synth_top,$(unit))) \
	    || status=1; \
	  for unit in $(PNR_UNITS); do printf '%-10s equivalence: %s\n' $$unit \
	    "$$(cat $(PNR_OUT)/$$unit/eq/result.txt 2>/dev/null || echo not run)"; done; \
	  exit $$status

pnr-eq: $(SYNTH_OUT)/flow.env
	@$(MAKE) --no-print-directory -k $(addprefix pnr-eq-,$(PNR_UNITS))

# Synthesis, layout, figures and equivalence of one unit. The proof runs on any routed netlist that the
# flow wrote, also where the flow stopped later or the figures fail.
pnr-%: $(SYNTH_OUT)/flow.env
	@$(MAKE) --no-print-directory pnr-synth-$*
	@status=0; $(MAKE) --no-print-directory pnr-layout-$* || status=1; \
	  $(PNR_SUMMARY) --build $(PNR_OUT) $*:$(call synth_top,$*) || status=1; \
	  $(MAKE) --no-print-directory pnr-eq-$* || status=1; \
	  if [ $$status = 0 ]; then echo "pnr $*: passed"; else echo "pnr $*: failed"; fi; exit $$status

# Synthesis with the unit budgets, keeping the inner stages for the equivalence checker
pnr-synth-%: $(SYNTH_OUT)/flow.env
	@if [ -z "$(call synth_f,$*)" ]; then echo "pnr $*: no file list"; exit 1; fi
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/eq/in
	@echo "pnr $*: synthesis of $(call synth_top,$*) $(call pnr_params,$*) with the unit budgets"
	@set -f; . $(abspath $(SYNTH_OUT))/flow.env; \
	  eval "$$($(FLOW_MAKE) -s DESIGN_NAME=$(call synth_top,$*) print-SDC_UNIT print-SDC_TOP_INPUTS \
	    | sed -E "s/^([A-Z_]+): (.*)$$/export \1='\2'/")"; \
	  gatesyn tools/synth.tcl -top $(call synth_top,$*) -f $(call synth_f,$*) \
	    -sdc syn/bhr_top.sdc -out $(PNR_OUT)/$*/synth -threads $(PNR_THREADS) -define BHR_USE_MACROS \
	    -memory_max_bits $(SYNTH_MEMORY_MAX_BITS) -stages $(abspath $(PNR_OUT)/$*/eq/in/stages) \
	    $(addprefix -param ,$(call pnr_params,$*)) \
	    $$(for lib in $$WC_LIB_FILES; do printf -- '-lib %s ' $$lib; done) \
	    -tech_lef $$TECH_LEF -lef $$SC_LEF -rc $$SET_RC_TCL \
	    $$(for cell in $$DONT_USE_CELLS; do printf -- "-dont_use %s " "$$cell"; done) \
	    > $(PNR_OUT)/$*/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_OUT)/$*/synth/synth.log; echo "pnr $*: synthesis failed"; exit 1; }
	@if grep -E '$(SYNTH_ERROR_PATTERN)' $(PNR_OUT)/$*/synth/synth.log; then \
	  echo "pnr $*: synthesis failed, a constraint was not applied"; exit 1; fi
	@grep -E '^Note: \[FLOW-04[0-2]\]' $(PNR_OUT)/$*/synth/synth.log | cut -c1-160 | sed 's/^/pnr $*: /'

# The flow from the synthesized netlist to a routed GDS, in one call so that no stage is redone. The
# flow runs one stage at a time: under the jobs of make pnr it looked for its own stage outputs before
# they were written and stopped.
pnr-layout-%:
	@echo "pnr $*: layout on $(PNR_CORES) cores, log in $(PNR_OUT)/$*/flow.log"
	@start=$$(date +%s); $(call pnr_flow,$*) $(PNR_FLOW_TARGET) > $(PNR_OUT)/$*/flow.log 2>&1 \
	  || { tail -30 $(PNR_OUT)/$*/flow.log; echo "pnr $*: layout failed"; exit 1; }; \
	  echo "pnr $*: layout done in $$(( $$(date +%s) - start )) s"

PNR_FLOW_TARGET ?= finish

# Equivalence of the routed netlist with the RTL. The checker refuses inputs in its working folder, so
# they go one folder below it, and only its exit code 0 passes. Where the reference has x values (such as
# the read data that the RAM models spoil outside a read), undriven nets or case directives, synthesis
# was free to choose their values, so the job takes them as don't care, as gatesyn help ref advises.
# The proofs of make pnr run one at a time, because the largest takes over half of the machine's memory,
# and the time given is that of the proof alone. Where the walk over the stages passes its share of time
# or memory, or the kernel ends it for lack of memory, the checker starts again without the stages. The
# result then says so, so that a proof stopped for lack of memory is told from one that the design fails.
pnr-eq-%: $(SYNTH_OUT)/flow.env
	@top=$(call synth_top,$*); eq=$(PNR_OUT)/$*/eq; \
	  netlist=$(PNR_OUT)/$*/results/asap7/$$top/$*/6_final.v; \
	  test -f $$netlist || { echo "pnr $*: equivalence failed, no routed netlist $$netlist"; \
	    echo "failed, no routed netlist" > $$eq/result.txt; exit 1; }; \
	  test -d $$eq/in/stages || { echo "pnr $*: equivalence failed, no stages of synthesis"; \
	    echo "failed, no stages" > $$eq/result.txt; exit 1; }; \
	  echo "pnr $*: equivalence of the routed netlist with the RTL"; \
	  rm -f $$eq/result.txt $$eq/in/ref.v* && cp $$netlist $$eq/in/net.v; \
	  set -f; . $(abspath $(SYNTH_OUT))/flow.env; \
	  gatesyn ref --top $$top $$(for lib in $$WC_LIB_FILES; do printf -- '--lib %s ' $$lib; done) \
	    -o $$eq/in/ref.v --findings $$eq/in/findings.txt -D BHR_USE_MACROS \
	    $(addprefix -G ,$(call pnr_params,$*)) -f $(call synth_f,$*) > $$eq/ref.log 2>&1 \
	  || { tail -5 $$eq/ref.log; echo "pnr $*: equivalence failed, no reference"; \
	    echo "failed, no reference" > $$eq/result.txt; exit 1; }; \
	  golden_x=free; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $$eq/in/findings.txt; then golden_x=dont_care; fi; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$$top'"; \
	    echo "verilog_design2_top: '$$top'"; \
	    echo "liberty_files: [$$(for lib in $$WC_LIB_FILES; do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
	    echo "mode: replace"; \
	    echo "golden_x: $$golden_x"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk']"; \
	    echo "hints: ['in/stages']"; \
	    echo "budget_wall_s: $(EQ_WALL_S)"; \
	    echo "threads: $(EQ_THREADS)"; } > $$eq/job.yaml; \
	  status=0; rm -f $$eq/seconds.txt; \
	  (cd $$eq && flock $(abspath $(PNR_OUT))/eq.lock sh -c 'start=$$(date +%s); status=0; \
	    eqcheck --config job.yaml > eq.log 2>&1 || status=$$?; \
	    echo $$(( $$(date +%s) - start )) > seconds.txt; exit $$status') || status=$$?; \
	  seconds=$$(cat $$eq/seconds.txt 2>/dev/null || echo unknown); \
	  if [ $$status = 0 ]; then echo "equivalent ($$seconds s)" > $$eq/result.txt; \
	  else note=; grep -q '^eqcheck: ladder left out' $$eq/eq.log && note=', without the stages'; \
	    echo "failed, exit $$status ($$seconds s)$$note" > $$eq/result.txt; tail -5 $$eq/eq.log; fi; \
	  echo "pnr $*: equivalence $$(cat $$eq/result.txt)"; exit $$status
