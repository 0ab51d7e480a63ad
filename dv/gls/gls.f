+define+BHR_NETLIST
rtl/common/bhr_pkg.sv
rtl/ncache/bhr_ncache_pkg.sv
dv/gls/bhr_macro_models.sv
dv/common/macros/asap7_macros.sv
dv/model/bhr_model_pkg.sv
-f dv/bfm/bfm.f
dv/common/bhr_reset_mark.sv
+incdir+dv/top
dv/top/tb_top.sv
