# Top-level tests and the loopback test of the bus-functional models
TB_OUT := $(BUILD)/tb

TESTS += bfm_loop
bfm_loop_F := dv/bfm/tb_bfm_loop.f
bfm_loop_TOP := tb_bfm_loop
bfm_loop_SEEDS := 1 2 3

# Modules started from random state in the random-initial-state runs. A random 1 in the top's
# registered reset lets the units take one step from random state in the first cycle, while rst_n
# holds the ports off. The bin manager's checker therefore starts at the first reset.
TOP_RANDOM_INIT_SORT := bhr_top bhr_ctx bhr_key bhr_bin bhr_mem bhr_hit bhr_fifo bhr_skid \
  bhr_rr_arb bhr_age_matrix bhr_pipe
TOP_RANDOM_INIT_FULL := $(TOP_RANDOM_INIT_SORT) bhr_sched bhr_ncache bhr_box bhr_tri bhr_inst

# Scenes: a small team scene for the functional tests, the full one for the targets, and the small
# one with moving instances for the motion tests
SCENE_SMALL := --sphere-subdiv 2 --cube-cells 4 --room-cells 8 --instances 9 --image 16
gen_scene = $(PYTHON) dv/scenes/gen_scene.py --scene $(1) --out $(TB_OUT)/$(2) $(3)

# Sort-only build: name, seeds, then extra plusargs
define sort_test
TESTS += $(1)
$(1)_F := dv/top/tb_sort.f
$(1)_TOP := tb_top
$(1)_SEEDS := $(2)
$(1)_ARGS := -GBUILD_SEL=1 +test=$(1) $(3)
endef

# Full build: name, seeds, scene kind, scene options
define full_test
TESTS += $(1)
$(1)_F := dv/top/tb_full.f
$(1)_TOP := tb_top
$(1)_SEEDS := $(2)
$(1)_PRE := $(call gen_scene,$(3),$(1)/scene,$(4))
$(1)_ARGS := -GBUILD_SEL=0 +test=$(1) +scene=$(TB_OUT)/$(1)/scene
endef

ifneq ($(wildcard rtl/bhr_sort.f),)
$(eval $(call sort_test,sort_basic,1 2 3))
$(eval $(call sort_test,sort_order,1 2))
$(eval $(call sort_test,sort_commit,1 2 3))
$(eval $(call sort_test,sort_commit_issue,1 2))
$(eval $(call sort_test,sort_abort,1 2))
$(eval $(call sort_test,sort_flush,1))
$(eval $(call sort_test,sort_flush_intake,1 2))
$(eval $(call sort_test,sort_open_lists,1 2))
$(eval $(call sort_test,sort_reset_access,1))
$(eval $(call sort_test,sort_ring_error,1 2))
$(eval $(call sort_test,sort_ring_full,1))
$(eval $(call sort_test,sort_reset,1 2 3))
$(eval $(call sort_test,sort_invalid,1))
$(eval $(call sort_test,sort_age,1 2))
$(eval $(call sort_test,sort_store_full,1))
$(eval $(call sort_test,sort_user_time,1 2))

# Random initial state: the basic test with the block started from random two-state values
TESTS += sort_random_init
sort_random_init_F := dv/top/tb_sort.f
sort_random_init_TOP := tb_top
sort_random_init_SEEDS := 3 4 5
sort_random_init_ARGS := -GBUILD_SEL=1 +test=sort_basic
sort_random_init_RANDOM_INIT := $(TOP_RANDOM_INIT_SORT)
else
$(info test: sort-only top-level tests not declared, rtl/bhr_sort.f does not exist yet)
endif

ifneq ($(wildcard rtl/bhr_full.f),)
$(eval $(call full_test,full_scene,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_edges,1,edges,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_zero_dirs,1,edges,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_verdicts,1 2,mixed,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_abort,1,nonopaque,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_errors,1,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_spill,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_spill_late,1,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_rewrite,1,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_reset,1 2 3,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_age_load,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_abort_age,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_commit,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_cache_ctx,1,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_port_stall,1 2,mixed,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_abort_verdict,1 2,nonopaque,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_abort_load,1 2,nonopaque,--sphere-subdiv 2 --cube-cells 4))
$(eval $(call full_test,full_flush_intake,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_open_lists,1 2,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_reset_access,1,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_deep_load,1 2 3,team,$(SCENE_SMALL)))
$(eval $(call full_test,full_motion,1 2,motion,$(SCENE_SMALL)))
$(eval $(call full_test,full_motion_steps,1 2,motion,$(SCENE_SMALL)))
$(eval $(call full_test,full_motion_reset,1 2,motion,$(SCENE_SMALL)))
$(eval $(call full_test,full_perf_sort,1,team,$(SCENE_SMALL) --bounces 2))
$(eval $(call full_test,full_perf_box,1,team,))
$(eval $(call full_test,full_qtri,1 2,mixed,--sphere-subdiv 2 --cube-cells 4 --quantized mixed))
$(eval $(call full_test,full_qtri_errors,1,mixed,--sphere-subdiv 2 --cube-cells 4 --quantized mixed))
$(eval $(call full_test,full_qtri_commit,1,mixed,--sphere-subdiv 2 --cube-cells 4 --quantized mixed))
$(eval $(call full_test,full_qtri_edges,1,edges,--sphere-subdiv 2 --cube-cells 4 --quantized all))
$(eval $(call full_test,full_qtri_reset,1,team,$(SCENE_SMALL) --quantized all))
$(eval $(call full_test,full_qtri_load,1,nonopaque,--sphere-subdiv 2 --cube-cells 4 --quantized all))

# The quota test writes its own small trees and needs no scene
TESTS += full_quota_small
full_quota_small_F := dv/top/tb_full.f
full_quota_small_TOP := tb_top
full_quota_small_SEEDS := 1 2
full_quota_small_ARGS := -GBUILD_SEL=0 +test=full_quota_small

full_perf_sort_TIMEOUT := 1800
full_perf_sort_ARGS += +perf_presort +perf_levels
full_perf_box_TIMEOUT := 1800

TESTS += full_random_init
full_random_init_F := dv/top/tb_full.f
full_random_init_TOP := tb_top
full_random_init_SEEDS := 3
full_random_init_PRE := $(call gen_scene,team,full_random_init/scene,$(SCENE_SMALL))
full_random_init_ARGS := -GBUILD_SEL=0 +test=full_scene +scene=$(TB_OUT)/full_random_init/scene
full_random_init_RANDOM_INIT := $(TOP_RANDOM_INIT_FULL)
else
$(info test: full-build top-level tests not declared, rtl/bhr_full.f does not exist yet)
endif
