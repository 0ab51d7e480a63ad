# Simulator and synthesis commands, included by the Makefile

# Commands that the checks need on PATH
TOOL_COMMANDS := poppy gatesyn

# Compiled designs, kept so that the seeds and tests of one bench compile it once
SIM_CACHE ?= $(BUILD)/sim-cache

# Simulation of one seed, with assertions on:
# $(call sim_cmd,FILE_LIST,TOP,SEED,RANDOM_INIT_MODULES,PLUSARGS)
sim_cmd = poppy sim -f $(1) --top $(2) --seed $(3) --cache $(SIM_CACHE) \
  $(if $(strip $(TEST_ERROR_LIMIT)),--stop-after-errors $(TEST_ERROR_LIMIT)) \
  $(if $(strip $(4)),--two-state=random:$(3) $(addprefix --two-state-module ,$(4))) $(5)

# Report forms of the simulator, which the test runner reads from each log
SIM_REPORTS := tools/sim_reports.tsv

# Build of a bench without a run: $(call sim_elab_cmd,FILE_LIST,TOP,PARAMETERS)
sim_elab_cmd = poppy elab -f $(1) --top $(2) $(3)

# Latch, loop, undriven and multiply-driven checks of synthesis:
# $(call elab_cmd,FILE_LIST,TOP,PARAMETERS,BLACK_BOXES)
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) \
  $(addprefix -G,$(3)) $(addprefix --blackbox ,$(4))

# Lines of an elaboration log that report a warning
ELAB_WARNING_PATTERN := ^Warning:

# Equivalence of a mutant with the RTL, run in FOLDER with the sources in gold/ and gate/, after make
# has written MUTANT_EQ_ENV: $(call mutant_eq_cmd,FOLDER,TOP,SOURCES)
MUTANT_EQ_ENV = $(SYNTH_OUT)/flow.env
MUTANT_EQ_WALL_S ?= 600
mutant_eq_cmd = EQ_MUTANT_WALL_S=$(MUTANT_EQ_WALL_S) EQ_MUTANT_THREADS=$(JOBS) \
  bash $(CURDIR)/tools/mutant_eq.sh $(abspath $(MUTANT_EQ_ENV)) $(1) $(2) $(3)

# What a mutant proof by the checker reads beside the sources, and the versions that key a recorded proof
MUTANT_EQ_INPUTS = tools/mutant_eq.sh $(MUTANT_EQ_ENV)
MUTANT_EQ_VERSIONS := gatesyn --version; eqcheck --version

# Versions of the in-house tools
TOOL_VERSION_COMMANDS := poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Synthesis and layout
include tools/synth.mk
include tools/gls.mk
