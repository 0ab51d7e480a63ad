# Packet writer proofs

[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 16
cover: mode cover
cover: depth 30
timeout 300

[engines]
bounded: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang bhr_pkg.sv bhr_cfg_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_fifo.sv bhr_rr_arb.sv bhr_ram_1r1w.sv bhr_mem_writer.sv bhr_ref_queue.sv bhr_ref_writer.sv bhr_mem_writer_formal.sv --top bhr_mem_writer_formal
cutpoint w:u_dut.tag_rdata
prep -top bhr_mem_writer_formal
memory_map
opt -fast

[files]
rtl/common/bhr_pkg.sv
rtl/common/bhr_cfg_if.sv
rtl/common/bhr_pkt_if.sv
rtl/common/bhr_vr_if.sv
rtl/common/bhr_fifo.sv
rtl/common/bhr_rr_arb.sv
rtl/common/bhr_ram_1r1w.sv
rtl/mem/bhr_mem_writer.sv
dv/formal/bhr_ref_queue.sv
dv/formal/bhr_ref_writer.sv
dv/formal/bhr_mem_writer_formal.sv
