-f dv/mem/tb_mem_sort.f
dv/formal/bhr_ref_queue.sv
dv/formal/bhr_ref_mem_write.sv
dv/formal/bhr_mem_sva.sv
dv/formal/bhr_ref_writer.sv
dv/formal/bhr_mem_writer_sva.sv
