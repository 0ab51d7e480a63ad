# Round-robin arbiter proofs

[tasks]
n3
n4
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
n3: read_slang bhr_ref_waits.sv bhr_rr_arb.sv bhr_rr_arb_formal.sv --top bhr_rr_arb_formal -G N=3
n4: read_slang bhr_ref_waits.sv bhr_rr_arb.sv bhr_rr_arb_formal.sv --top bhr_rr_arb_formal -G N=4
cover: read_slang bhr_ref_waits.sv bhr_rr_arb.sv bhr_rr_arb_formal.sv --top bhr_rr_arb_formal -G N=4
prep -top bhr_rr_arb_formal
memory_map
opt -fast

[files]
dv/formal/bhr_ref_waits.sv
rtl/common/bhr_rr_arb.sv
dv/formal/bhr_rr_arb_formal.sv
