-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/ctx/ctx.f
-f rtl/key/key.f
-f rtl/bin/bin.f
-f rtl/mem/mem.f
-f rtl/hit/hit.f
-f rtl/setup/setup.f
-f rtl/box/box.f
-f rtl/tri/tri.f
-f rtl/inst/inst.f
-f rtl/ncache/ncache.f
-f rtl/sched/sched.f
rtl/top/bhr_top.sv
