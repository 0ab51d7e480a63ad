rtl/bin/bhr_bin_pkg.sv
rtl/bin/bhr_bin_pick.sv
rtl/bin/bhr_bin_free.sv
rtl/bin/bhr_bin_order.sv
rtl/bin/bhr_bin_store.sv
rtl/bin/bhr_bin_lists.sv
rtl/bin/bhr_bin_chain.sv
rtl/bin/bhr_bin.sv
rtl/bin/bhr_bin_chk.sv
