rtl/tri/bhr_tri_decode.sv
rtl/tri/bhr_tri.sv
rtl/tri/bhr_tri_chk.sv
