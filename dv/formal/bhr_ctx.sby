# Context commit proofs

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang bhr_pkg.sv bhr_ctx_context.sv bhr_ref_ctx.sv bhr_ctx_formal.sv --top bhr_ctx_formal
prep -top bhr_ctx_formal
memory_map
opt -fast

[files]
rtl/common/bhr_pkg.sv
rtl/ctx/bhr_ctx_context.sv
dv/formal/bhr_ref_ctx.sv
dv/formal/bhr_ctx_formal.sv
