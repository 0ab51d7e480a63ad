# FIFO proofs

[tasks]
depth3
depth4
ram4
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
ram4: read_slang bhr_ref_queue.sv bhr_ram_1r1w.sv bhr_fifo_ram.sv bhr_fifo.sv bhr_fifo_formal.sv --top bhr_fifo_formal -G DEPTH=4 -G RAM=1
cover: read_slang bhr_ref_queue.sv bhr_fifo.sv bhr_fifo_formal.sv --top bhr_fifo_formal -G DEPTH=3
prep -top bhr_fifo_formal
memory_map
~ram4: opt -fast

[files]
dv/formal/bhr_ref_queue.sv
rtl/common/bhr_ram_1r1w.sv
rtl/common/bhr_fifo_ram.sv
rtl/common/bhr_fifo.sv
dv/formal/bhr_fifo_formal.sv
