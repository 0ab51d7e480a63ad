rtl/fp/bhr_fp_csa.sv
rtl/fp/bhr_fp_prefix_add.sv
rtl/fp/bhr_fp_add.sv
rtl/fp/bhr_fp_add_chk.sv
rtl/fp/bhr_fp_mul.sv
rtl/fp/bhr_fp_rcp.sv
rtl/fp/bhr_fp_to_fixed.sv
rtl/fp/bhr_fp_widen.sv
