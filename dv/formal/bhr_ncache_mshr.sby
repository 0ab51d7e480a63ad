# Node cache MSHR proofs

[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 7
cover: mode cover
cover: depth 8
timeout 300

[engines]
bounded: abc bmc3
cover: smtbmc yices

[script]
read_slang bhr_pkg.sv bhr_pipe_if.sv bhr_ram_1r1w.sv bhr_fifo.sv bhr_ncache_pkg.sv bhr_ncache_mshr.sv bhr_ncache_mshr_formal_check.sv bhr_ncache_mshr_formal.sv --top bhr_ncache_mshr_formal
prep -top bhr_ncache_mshr_formal
bounded: memory_map

[files]
rtl/common/bhr_pkg.sv
rtl/common/bhr_pipe_if.sv
rtl/common/bhr_ram_1r1w.sv
rtl/common/bhr_fifo.sv
rtl/ncache/bhr_ncache_pkg.sv
rtl/ncache/bhr_ncache_mshr.sv
dv/formal/bhr_ncache_mshr_formal_check.sv
dv/formal/bhr_ncache_mshr_formal.sv
