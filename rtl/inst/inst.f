rtl/inst/bhr_inst_row.sv
rtl/inst/bhr_inst_lerp.sv
rtl/inst/bhr_inst.sv
rtl/inst/bhr_inst_chk.sv
