-f rtl/common/common.f
-f rtl/bin/bin.f
dv/model/bhr_model_pkg.sv
dv/bin/bhr_bin_sb.sv
dv/bin/bhr_bin_tb.sv
dv/formal/bhr_bin_chain_sva.sv
