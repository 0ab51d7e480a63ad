-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/key/key.f
dv/model/bhr_model_pkg.sv
dv/key/bhr_key_tb.sv
