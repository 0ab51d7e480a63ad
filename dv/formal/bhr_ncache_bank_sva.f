-f dv/ncache/ncache_tb.f
dv/formal/bhr_ncache_bank_sva.sv
