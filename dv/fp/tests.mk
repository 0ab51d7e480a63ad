# Test of the FP32 library against generated vectors
TESTS += fp
fp_F := dv/fp/tb_fp.f
fp_TOP := tb_fp
fp_SEEDS := 1
fp_PRE := $(PYTHON) dv/fp/gen_fp_vectors.py $(BUILD)/fp
fp_ARGS := +vectors=$(BUILD)/fp
