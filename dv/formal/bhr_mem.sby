# Memory port write proofs

[tasks]
full
sort
full_cover
sort_cover

[options]
full: mode prove
sort: mode prove
full_cover: mode cover
sort_cover: mode cover
full_cover: depth 16
sort_cover: depth 16
timeout 300

[engines]
full: abc pdr
sort: abc pdr
full_cover: smtbmc yices
sort_cover: smtbmc yices

[script]
full: read_slang bhr_pkg.sv bhr_axi_rd_if.sv bhr_axi_wr_if.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_ram_1r1w.sv bhr_mem_writer.sv bhr_mem.sv bhr_ref_queue.sv bhr_ref_mem_write.sv bhr_mem_formal.sv --top bhr_mem_formal -G SORT=0
full_cover: read_slang bhr_pkg.sv bhr_axi_rd_if.sv bhr_axi_wr_if.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_ram_1r1w.sv bhr_mem_writer.sv bhr_mem.sv bhr_ref_queue.sv bhr_ref_mem_write.sv bhr_mem_formal.sv --top bhr_mem_formal -G SORT=0
sort: read_slang bhr_pkg.sv bhr_axi_rd_if.sv bhr_axi_wr_if.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_ram_1r1w.sv bhr_mem_writer.sv bhr_mem.sv bhr_ref_queue.sv bhr_ref_mem_write.sv bhr_mem_formal.sv --top bhr_mem_formal -G SORT=1
sort_cover: read_slang bhr_pkg.sv bhr_axi_rd_if.sv bhr_axi_wr_if.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_ram_1r1w.sv bhr_mem_writer.sv bhr_mem.sv bhr_ref_queue.sv bhr_ref_mem_write.sv bhr_mem_formal.sv --top bhr_mem_formal -G SORT=1
cutpoint w:u_dut.packet_aw_valid w:u_dut.packet_aw_id w:u_dut.packet_aw_addr w:u_dut.packet_aw_len w:u_dut.packet_w_valid w:u_dut.packet_w_data
cutpoint w:u_dut.order_valid w:u_dut.order_head w:u_dut.order_in_ready
prep -top bhr_mem_formal
memory_map
opt -fast

[files]
rtl/common/bhr_pkg.sv
rtl/common/bhr_axi_rd_if.sv
rtl/common/bhr_axi_wr_if.sv
rtl/common/bhr_cfg_if.sv
rtl/common/bhr_evt_if.sv
rtl/common/bhr_pkt_if.sv
rtl/common/bhr_vr_if.sv
rtl/common/bhr_fifo.sv
rtl/common/bhr_skid.sv
rtl/common/bhr_rr_arb.sv
rtl/common/bhr_ram_1r1w.sv
rtl/mem/bhr_mem_writer.sv
rtl/mem/bhr_mem.sv
dv/formal/bhr_ref_queue.sv
dv/formal/bhr_ref_mem_write.sv
dv/formal/bhr_mem_formal.sv
