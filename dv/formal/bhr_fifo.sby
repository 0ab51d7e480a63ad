# FIFO proofs

[tasks]
depth3
depth4
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang bhr_ref_queue.sv bhr_fifo.sv bhr_fifo_formal.sv --top bhr_fifo_formal -G DEPTH=3
depth4: read_slang bhr_ref_queue.sv bhr_fifo.sv bhr_fifo_formal.sv --top bhr_fifo_formal -G DEPTH=4
cover: read_slang bhr_ref_queue.sv bhr_fifo.sv bhr_fifo_formal.sv --top bhr_fifo_formal -G DEPTH=3
prep -top bhr_fifo_formal
memory_map
opt -fast

[files]
dv/formal/bhr_ref_queue.sv
rtl/common/bhr_fifo.sv
dv/formal/bhr_fifo_formal.sv
