rtl/box/bhr_box_pkg.sv
rtl/box/bhr_box_slab.sv
rtl/box/bhr_box_bracket.sv
rtl/box/bhr_box_sort.sv
rtl/box/bhr_box.sv
rtl/box/bhr_box_chk.sv
