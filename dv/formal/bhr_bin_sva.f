-f dv/bin/bin_tb.f
dv/formal/bhr_ref_free.sv
dv/formal/bhr_bin_free_sva.sv
dv/formal/bhr_bin_sva.sv
