-f rtl/common/common.f
-f rtl/hit/hit.f
dv/hit/bhr_hit_tb_pkg.sv
dv/hit/bhr_hit_tb.sv
