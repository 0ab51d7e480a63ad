rtl/ctx/bhr_ctx_perf.sv
rtl/ctx/bhr_ctx_context.sv
rtl/ctx/bhr_ctx.sv
rtl/ctx/bhr_ctx_context_chk.sv
rtl/ctx/bhr_ctx_chk.sv
