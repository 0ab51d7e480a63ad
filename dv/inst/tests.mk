# Test of the instance transformer against soft-float vectors
TESTS += inst
inst_F := dv/inst/inst_tb.f
inst_TOP := bhr_inst_tb
inst_SEEDS := 1 2
inst_RANDOM_INIT := bhr_inst
inst_PRE := $(PYTHON) dv/inst/gen_inst_vectors.py --seed 1 --count 6000 --out $(TEST_OUT)/inst/vectors.txt
inst_ARGS := +vectors=$(TEST_OUT)/inst/vectors.txt
