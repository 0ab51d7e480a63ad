-f dv/common/bhr_rr_arb.f
dv/formal/bhr_ref_waits.sv
dv/formal/bhr_rr_arb_sva.sv
