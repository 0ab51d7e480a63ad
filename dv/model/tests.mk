# Tests of the reference model
MODEL_OUT := $(BUILD)/model

# Arithmetic, ray setup, box, triangle, instance and sort-key vectors from softfloatpy
TESTS += model_softfloat
model_softfloat_F := dv/model/tb_softfloat.f
model_softfloat_TOP := tb_softfloat
model_softfloat_SEEDS := 1
model_softfloat_PRE := $(PYTHON) dv/model/check_softfloat.py --out $(MODEL_OUT)/softfloat --count 10000
model_softfloat_ARGS := +vectors=$(MODEL_OUT)/softfloat/vectors.txt +rcp_sweep

# Scenes against the float64 brute force, with FP32 and quantized leaves, time and motion cases, packets and
# queue occupancy
TESTS += model_selftest
model_selftest_F := dv/model/tb_model_selftest.f
model_selftest_TOP := tb_model_selftest
model_selftest_SEEDS := 1
model_selftest_PRE := $(PYTHON) dv/scenes/gen_scene.py --scene team --out $(MODEL_OUT)/scenes/team \
  && $(PYTHON) dv/scenes/gen_scene.py --scene edges --out $(MODEL_OUT)/scenes/edges --sphere-subdiv 2 --cube-cells 4 \
  && $(PYTHON) dv/scenes/gen_scene.py --scene nonopaque --out $(MODEL_OUT)/scenes/nonopaque --sphere-subdiv 2 --cube-cells 4 \
  && $(PYTHON) dv/scenes/gen_scene.py --scene mixed --out $(MODEL_OUT)/scenes/mixed --sphere-subdiv 2 --cube-cells 4 \
  && $(PYTHON) dv/scenes/gen_scene.py --scene motion --out $(MODEL_OUT)/scenes/motion --sphere-subdiv 2 --cube-cells 4 \
     --room-cells 8 --instances 9 --image 16 \
  && $(PYTHON) dv/scenes/gen_scene.py --scene edges --out $(MODEL_OUT)/scenes/edges_quantized --sphere-subdiv 2 \
     --cube-cells 4 --quantized all \
  && $(PYTHON) dv/scenes/gen_scene.py --scene mixed --out $(MODEL_OUT)/scenes/mixed_quantized --sphere-subdiv 2 \
     --cube-cells 4 --quantized mixed \
  && $(PYTHON) dv/scenes/gen_scene.py --scene team --out $(MODEL_OUT)/scenes/team_quantized --quantized all \
  && $(PYTHON) dv/scenes/gen_scene.py --scene team --out $(MODEL_OUT)/scenes/team_mixed --sphere-subdiv 2 --cube-cells 4 \
     --room-cells 8 --instances 9 --image 16 --quantized mixed
model_selftest_ARGS := +scenes=$(MODEL_OUT)/scenes +cases=dv/tests/cases
