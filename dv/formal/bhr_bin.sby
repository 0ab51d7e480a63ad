# Bin manager proofs

[tasks]
bounded
chain
cover
join_drained

[options]
bounded: mode bmc
bounded: depth 15
chain: mode bmc
chain: depth 12
cover: mode cover
cover: depth 16
join_drained: mode cover
join_drained: depth 17
bounded: timeout 480
chain: timeout 480
cover: timeout 480
join_drained: timeout 1800

[engines]
bounded: abc bmc3
chain: abc bmc3
cover: smtbmc yices
join_drained: smtbmc yices

[script]
bounded: read_slang bhr_pkg.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_ram_1p.sv bhr_ram_1r1w.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_age_matrix.sv bhr_pipe.sv bhr_bin_pkg.sv bhr_bin_pick.sv bhr_bin_free.sv bhr_bin_order.sv bhr_bin_store.sv bhr_bin_lists.sv bhr_bin_chain.sv bhr_bin.sv bhr_bin_formal_store.sv bhr_bin_formal_check.sv bhr_bin_formal.sv --top bhr_bin_formal -G DEPTH=4 -G BINS=2 -G RELEASES=1
chain: read_slang bhr_pkg.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_ram_1p.sv bhr_ram_1r1w.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_age_matrix.sv bhr_pipe.sv bhr_bin_pkg.sv bhr_bin_pick.sv bhr_bin_free.sv bhr_bin_order.sv bhr_bin_store.sv bhr_bin_lists.sv bhr_bin_chain.sv bhr_bin.sv bhr_bin_formal_store.sv bhr_bin_formal_chain.sv bhr_bin_formal_check.sv bhr_bin_formal.sv --top bhr_bin_formal -G DEPTH=4 -G BINS=2 -G RELEASES=1
cover: read_slang bhr_pkg.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_ram_1p.sv bhr_ram_1r1w.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_age_matrix.sv bhr_pipe.sv bhr_bin_pkg.sv bhr_bin_pick.sv bhr_bin_free.sv bhr_bin_order.sv bhr_bin_store.sv bhr_bin_lists.sv bhr_bin_chain.sv bhr_bin.sv bhr_bin_formal_store.sv bhr_bin_formal_chain.sv bhr_bin_formal_check.sv bhr_bin_formal.sv --top bhr_bin_formal -G DEPTH=4 -G BINS=2 -G RELEASES=1
join_drained: read_slang -D BHR_FORMAL_JOIN_DRAINED bhr_pkg.sv bhr_cfg_if.sv bhr_evt_if.sv bhr_pkt_if.sv bhr_vr_if.sv bhr_ram_1p.sv bhr_ram_1r1w.sv bhr_fifo.sv bhr_skid.sv bhr_rr_arb.sv bhr_age_matrix.sv bhr_pipe.sv bhr_bin_pkg.sv bhr_bin_pick.sv bhr_bin_free.sv bhr_bin_order.sv bhr_bin_store.sv bhr_bin_lists.sv bhr_bin_chain.sv bhr_bin.sv bhr_bin_formal_store.sv bhr_bin_formal_chain.sv bhr_bin_formal_check.sv bhr_bin_formal.sv --top bhr_bin_formal -G DEPTH=4 -G BINS=2 -G RELEASES=1
prep -top bhr_bin_formal
cover: chformal -assert -remove a:src=*bhr_bin_formal_chain.sv*
join_drained: chformal -assert -remove a:src=*bhr_bin_formal_chain.sv*
bounded: memory_map
chain: chformal -assert -remove a:src=*bhr_bin_formal_check.sv* a:src=*bhr_bin_formal_store.sv*
chain: memory_map

[files]
rtl/common/bhr_pkg.sv
rtl/common/bhr_cfg_if.sv
rtl/common/bhr_evt_if.sv
rtl/common/bhr_pkt_if.sv
rtl/common/bhr_vr_if.sv
rtl/common/bhr_ram_1p.sv
rtl/common/bhr_ram_1r1w.sv
rtl/common/bhr_fifo.sv
rtl/common/bhr_skid.sv
rtl/common/bhr_rr_arb.sv
rtl/common/bhr_age_matrix.sv
rtl/common/bhr_pipe.sv
rtl/bin/bhr_bin_pkg.sv
rtl/bin/bhr_bin_pick.sv
rtl/bin/bhr_bin_free.sv
rtl/bin/bhr_bin_order.sv
rtl/bin/bhr_bin_store.sv
rtl/bin/bhr_bin_lists.sv
rtl/bin/bhr_bin_chain.sv
rtl/bin/bhr_bin.sv
dv/formal/bhr_bin_formal_store.sv
dv/formal/bhr_bin_formal_chain.sv
dv/formal/bhr_bin_formal_check.sv
dv/formal/bhr_bin_formal.sv
