-f dv/common/bhr_fifo.f
dv/formal/bhr_ref_queue.sv
dv/formal/bhr_fifo_sva.sv
