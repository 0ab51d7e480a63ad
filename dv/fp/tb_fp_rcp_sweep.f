rtl/common/bhr_pkg.sv
-f rtl/fp/fp.f
dv/fp/tb_fp_rcp_sweep.sv
