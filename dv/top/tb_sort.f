-f rtl/bhr_full.f
dv/model/bhr_model_pkg.sv
-f dv/bfm/bfm.f
+incdir+dv/top
dv/common/bhr_reset_mark.sv
dv/top/tb_top.sv
