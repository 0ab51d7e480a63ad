-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/setup/setup.f
-f rtl/sched/sched.f
dv/sched/bhr_sched_tb_pkg.sv
dv/sched/bhr_sched_tb.sv
