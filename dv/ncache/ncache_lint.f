-f rtl/common/common.f
-f rtl/ncache/ncache.f
dv/ncache/bhr_ncache_lint.sv
