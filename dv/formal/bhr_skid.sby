# Skid buffer proofs

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang bhr_ref_queue.sv bhr_skid.sv bhr_skid_formal.sv --top bhr_skid_formal
prep -top bhr_skid_formal
memory_map
opt -fast

[files]
dv/formal/bhr_ref_queue.sv
rtl/common/bhr_skid.sv
dv/formal/bhr_skid_formal.sv
