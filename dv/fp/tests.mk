# Test of the FP32 library against generated vectors
TESTS += fp
fp_F := dv/fp/tb_fp.f
fp_TOP := tb_fp
fp_SEEDS := 1
fp_PRE := $(PYTHON) dv/fp/gen_fp_vectors.py $(BUILD)/fp
fp_ARGS := +vectors=$(BUILD)/fp

# Reciprocal of 1.m for every significand against the vectorized model
TESTS += fp_rcp_sweep
fp_rcp_sweep_F := dv/fp/tb_fp_rcp_sweep.f
fp_rcp_sweep_TOP := tb_fp_rcp_sweep
fp_rcp_sweep_SEEDS := 1
fp_rcp_sweep_PRE := $(PYTHON) dv/fp/gen_fp_vectors.py --sweep-hex $(BUILD)/fp_rcp_sweep
fp_rcp_sweep_ARGS := +sweep=$(BUILD)/fp_rcp_sweep/rcp_sweep.hex
