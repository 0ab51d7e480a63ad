-f dv/mem/tb_mem_full.f
dv/formal/bhr_ref_queue.sv
dv/formal/bhr_ref_mem_write.sv
dv/formal/bhr_mem_sva.sv
