-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/setup/setup.f
-f rtl/tri/tri.f
dv/common/bhr_tb_clock_if.sv
dv/common/bhr_ray_tb_pkg.sv
dv/common/bhr_ray_setup_pair.sv
dv/tri/bhr_tri_tb.sv
