-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/setup/setup.f
-f rtl/inst/inst.f
dv/inst/bhr_inst_lint.sv
