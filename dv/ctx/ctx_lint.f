-f rtl/common/common.f
-f rtl/ctx/ctx.f
dv/ctx/bhr_ctx_lint.sv
