# Node cache bank tag proofs

[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 12
cover: mode cover
cover: depth 12
timeout 300

[engines]
bounded: abc bmc3
cover: smtbmc yices

[script]
read_slang bhr_pkg.sv bhr_ram_1p.sv bhr_ram_1r1w.sv bhr_fifo.sv bhr_ncache_pkg.sv bhr_ncache_bank.sv bhr_ncache_bank_formal.sv --top bhr_ncache_bank_formal
cutpoint w:u_dut.data_rdata
prep -top bhr_ncache_bank_formal
memory_map

[files]
rtl/common/bhr_pkg.sv
rtl/common/bhr_ram_1p.sv
rtl/common/bhr_ram_1r1w.sv
rtl/common/bhr_fifo.sv
rtl/ncache/bhr_ncache_pkg.sv
rtl/ncache/bhr_ncache_bank.sv
dv/formal/bhr_ncache_bank_formal.sv
