-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/setup/setup.f
-f rtl/box/box.f
dv/common/bhr_ray_tb_pkg.sv
dv/common/bhr_ray_setup_pair.sv
dv/common/bhr_tester_bench.sv
dv/box/bhr_box_tb.sv
