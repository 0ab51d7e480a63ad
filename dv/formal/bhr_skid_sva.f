-f dv/common/bhr_skid.f
dv/formal/bhr_ref_queue.sv
dv/formal/bhr_skid_sva.sv
