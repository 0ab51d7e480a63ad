-f dv/ctx/ctx_tb.f
dv/formal/bhr_ref_ctx.sv
dv/formal/bhr_ctx_sva.sv
