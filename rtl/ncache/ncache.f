rtl/ncache/bhr_ncache_pkg.sv
rtl/ncache/bhr_ncache_perf.sv
rtl/ncache/bhr_ncache_bank.sv
rtl/ncache/bhr_ncache_fill.sv
rtl/ncache/bhr_ncache_mshr.sv
rtl/ncache/bhr_ncache.sv
rtl/ncache/bhr_ncache_bank_chk.sv
rtl/ncache/bhr_ncache_mshr_chk.sv
rtl/ncache/bhr_ncache_chk.sv
rtl/ncache/bhr_ncache_stats.sv
