-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/box/box.f
dv/box/bhr_box_lint.sv
