rtl/key/bhr_key.sv
rtl/key/bhr_key_chk.sv
