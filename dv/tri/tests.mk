# Tests of the triangle tester and the ray setup against the arithmetic model
TESTS += tri
tri_F := dv/tri/tri_tb.f
tri_TOP := bhr_tri_tb
tri_SEEDS := 1 2 3
tri_PRE := $(PYTHON) dv/tri/gen_tri_vectors.py --seed 1 --rays 6000 --meshes 12 --mesh-rays 60 \
  --out $(TEST_OUT)/tri/vectors.txt
tri_ARGS := +vectors=$(TEST_OUT)/tri/vectors.txt
