# Tests of the box tester and the ray setup against the arithmetic model
TESTS += box
box_F := dv/box/box_tb.f
box_TOP := bhr_box_tb
box_SEEDS := 1 2 3
box_PRE := $(PYTHON) dv/box/gen_box_vectors.py --seed 1 --nodes 12000 --out $(TEST_OUT)/box/vectors.txt
box_ARGS := +vectors=$(TEST_OUT)/box/vectors.txt

# Boxes and distances at the top of the FP32 range, where float64 hits are culled
TESTS += box_limits
box_limits_F := dv/box/box_tb.f
box_limits_TOP := bhr_box_tb
box_limits_SEEDS := 1
box_limits_PRE := $(PYTHON) dv/box/gen_box_vectors.py --seed 1 --limits \
  --out $(TEST_OUT)/box_limits/vectors.txt
box_limits_ARGS := +vectors=$(TEST_OUT)/box_limits/vectors.txt
