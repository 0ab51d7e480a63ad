-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/ctx/ctx.f
-f rtl/key/key.f
-f rtl/bin/bin.f
-f rtl/mem/mem.f
-f rtl/hit/hit.f
rtl/top/bhr_top.sv
