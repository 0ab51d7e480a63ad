-f rtl/common/common.f
-f rtl/hit/hit.f
dv/hit/bhr_hit_lint.sv
