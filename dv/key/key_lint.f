-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/key/key.f
dv/key/bhr_key_lint.sv
