rtl/mem/bhr_mem_writer.sv
rtl/mem/bhr_mem.sv
rtl/mem/bhr_mem_chk.sv
rtl/mem/bhr_mem_writer_chk.sv
