# Simulation of the synthesized netlists of both builds, outside CI

GLS_OUT := $(BUILD)/gls
GLS_F := dv/gls/gls.f
GLS_BUILDS := sort full
GLS_SEED ?= 1

# The platform's cell models, read from the flow at run time; the filler cells have empty modules
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v

# A short top-level test per build: 8 warps of sort_basic, and full_scene on a small scene
GLS_SCENE := --sphere-subdiv 1 --cube-cells 2 --room-cells 2 --instances 1 --image 4
sort_GLS_ARGS := -GBUILD_SEL=1 +test=sort_basic +warps=8
full_GLS_ARGS := -GBUILD_SEL=0 +test=full_scene +scene=$(GLS_OUT)/full/scene
sort_GLS_RESET_ARGS := -GBUILD_SEL=1 +test=reset_known
full_GLS_RESET_ARGS := -GBUILD_SEL=0 +test=reset_known

# $(call gls_run,BUILD,NAME,PLUSARGS): one run of the netlist of BUILD from unknown values. It fails
# without the netlist or the cell models, on a netlist whose RTL hash differs from the tree's or is
# missing, on the simulator's exit code, and without a PASS line.
define gls_run
	@netlist=$(SYNTH_OUT)/$(1)/bhr_top.v; log=$(GLS_OUT)/$(1)/$(2).log; mkdir -p $(GLS_OUT)/$(1); \
	  [ -f $$netlist ] || { echo "gls $(1) $(2): failed, no netlist, run make synth-$(1) first"; exit 1; }; \
	  $(call rtl_hash_cmd,$(1)) --check $(SYNTH_OUT)/$(1)/rtl.sha256 || { echo "gls $(1) $(2): failed,"\
	    "its RTL hash is missing or differs from the tree's, run make synth-$(1) again"; exit 1; }; \
	  [ -d "$(GLS_CELL_DIR)" ] || { echo "gls $(1) $(2): failed, no cell models in $(GLS_CELL_DIR)"; exit 1; }; \
	  echo "gls $(1) $(2): netlist $$netlist, log $$log"; start=$$(date +%s); \
	  poppy sim -f $(GLS_F) $$netlist $(addprefix -v ,$(GLS_CELLS)) -nospecify --timescale 1ns/1ps --top tb_top \
	    --seed $(GLS_SEED) $(3) > $$log 2>&1; status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  grep -E '^(PASS|FAIL)|cycles run|initialization ended' $$log | cut -c1-200; \
	  if [ $$status -eq 0 ] && grep -q '^PASS' $$log; then \
	    echo "gls $(1) $(2): passed in $$seconds s"; \
	  else grep -E 'ERROR|Error|error' $$log | head -20; echo "gls $(1) $(2): failed (exit $$status) in $$seconds s"; exit 1; fi
endef

.PHONY: gls gls-reset

gls: $(addprefix gls-,$(GLS_BUILDS))
gls-reset: $(addprefix gls-reset-,$(GLS_BUILDS))

gls-sort:
	$(call gls_run,sort,sort_basic,$(sort_GLS_ARGS))

gls-full:
	@mkdir -p $(GLS_OUT)/full && $(PYTHON) dv/scenes/gen_scene.py --scene team \
	  --out $(GLS_OUT)/full/scene $(GLS_SCENE) > $(GLS_OUT)/full/scene.log 2>&1 \
	  || { cat $(GLS_OUT)/full/scene.log; echo "gls full: failed, no scene"; exit 1; }
	$(call gls_run,full,full_scene,$(full_GLS_ARGS))

gls-reset-%:
	$(call gls_run,$*,reset_known,$($*_GLS_RESET_ARGS))
