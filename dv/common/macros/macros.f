dv/common/macros/bhr_fakeram_model.sv
dv/common/macros/bhr_fakeregfile_model.sv
dv/common/macros/asap7_macros.sv
