# Free list proofs

[tasks]
depth4
depth8
cover

[options]
depth4: mode prove
depth8: mode bmc
depth8: depth 20
cover: mode cover
cover: depth 24
timeout 300

[engines]
depth4: abc pdr
depth8: smtbmc yices
cover: smtbmc yices

[script]
depth4: read_slang bhr_ram_1r1w.sv bhr_fifo.sv bhr_bin_free.sv bhr_ref_free.sv bhr_bin_free_formal.sv --top bhr_bin_free_formal -G DEPTH=4
depth8: read_slang bhr_ram_1r1w.sv bhr_fifo.sv bhr_bin_free.sv bhr_ref_free.sv bhr_bin_free_formal.sv --top bhr_bin_free_formal -G DEPTH=8
cover: read_slang bhr_ram_1r1w.sv bhr_fifo.sv bhr_bin_free.sv bhr_ref_free.sv bhr_bin_free_formal.sv --top bhr_bin_free_formal -G DEPTH=8
prep -top bhr_bin_free_formal
memory_map
opt -fast

[files]
rtl/common/bhr_ram_1r1w.sv
rtl/common/bhr_fifo.sv
rtl/bin/bhr_bin_free.sv
dv/formal/bhr_ref_free.sv
dv/formal/bhr_bin_free_formal.sv
