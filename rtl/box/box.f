rtl/box/bhr_box.sv
rtl/box/bhr_box_chk.sv
