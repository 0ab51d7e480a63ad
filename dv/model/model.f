rtl/common/bhr_pkg.sv
dv/model/bhr_model_pkg.sv
