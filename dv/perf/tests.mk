# Long performance measurements, outside make test
PERF_TESTS :=
PERF_OUT := $(BUILD)/perf

# Sorting workloads: the centre 64 x 64 pixels of a 1,920 x 1,080 frame (frame, the measurement), the
# tuning regions of the same frame centred in its left and right halves on the same rows (tune_left,
# tune_right), or the whole room in a 64 x 64 frame (thumbnail), four diffuse bounce rays a primary hit.
# frame_qtri is the frame with every BLAS and the TLAS's triangles in quantized leaves, a diagnostic
# workload that the sorting target does not apply to.
PERF_WORKLOAD ?= frame
PERF_SCENE_frame := --frame 1920x1080 --region 64 --bounces 4
PERF_SCENE_tune_left := --frame 1920x1080 --region 64 --region-at 448x508 --bounces 4
PERF_SCENE_tune_right := --frame 1920x1080 --region 64 --region-at 1408x508 --bounces 4
PERF_SCENE_thumbnail := --image 64 --bounces 4
PERF_SCENE_frame_qtri := --frame 1920x1080 --region 64 --bounces 4 --quantized all
PERF_TARGET_ARG := $(if $(filter frame_qtri,$(PERF_WORKLOAD)),,+perf_target)
PERF_RUN := $(if $(filter frame_qtri,$(PERF_WORKLOAD)),perf_qtri,perf_sort)
ifeq ($(PERF_SCENE_$(PERF_WORKLOAD)),)
$(error PERF_WORKLOAD is $(PERF_WORKLOAD), not frame, tune_left, tune_right, thumbnail or frame_qtri)
endif

ifneq ($(wildcard rtl/bhr_full.f),)
# The diagnostic workload runs under a name of its own, so that its result never stands for the
# measurement's
PERF_TESTS += $(PERF_RUN)
$(PERF_RUN)_F := dv/top/tb_full.f
$(PERF_RUN)_TOP := tb_top
$(PERF_RUN)_SEEDS := 1
$(PERF_RUN)_TIMEOUT := 14400
$(PERF_RUN)_PRE = $(call gen_scene,team,$(PERF_RUN)/scene,$(PERF_SCENE_$(PERF_WORKLOAD)))
$(PERF_RUN)_ARGS = -GBUILD_SEL=0 +test=full_perf_sort $(PERF_TARGET_ARG) +perf_presort +perf_levels \
  +scene=$(TB_OUT)/$(PERF_RUN)/scene
endif

.PHONY: perf

# The runner takes the manifest of the performance tests in place of the test list
perf: TESTS = $(PERF_TESTS)
perf: TEST_OUT = $(PERF_OUT)
perf:
	$(shell mkdir -p $(PERF_OUT))
	$(file >$(PERF_OUT)/manifest.tsv,$(test_manifest))
	@$(PYTHON) dv/run_tests.py --manifest $(PERF_OUT)/manifest.tsv --known $(KNOWN_ISSUES) \
	  --reports $(SIM_REPORTS) --out $(PERF_OUT) --jobs $(JOBS)
