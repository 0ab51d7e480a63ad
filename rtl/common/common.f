rtl/common/bhr_pkg.sv
rtl/common/bhr_axi_rd_if.sv
rtl/common/bhr_axi_wr_if.sv
rtl/common/bhr_cfg_if.sv
rtl/common/bhr_credit_if.sv
rtl/common/bhr_evt_if.sv
rtl/common/bhr_pipe_if.sv
rtl/common/bhr_pkt_if.sv
rtl/common/bhr_vr_if.sv
rtl/common/bhr_ram_1p.sv
rtl/common/bhr_ram_1r1w.sv
rtl/common/bhr_fifo_ram.sv
rtl/common/bhr_fifo.sv
rtl/common/bhr_skid.sv
rtl/common/bhr_rr_arb.sv
rtl/common/bhr_age_matrix.sv
rtl/common/bhr_pipe.sv
rtl/common/bhr_ram_1p_chk.sv
rtl/common/bhr_ram_1r1w_chk.sv
rtl/common/bhr_fifo_chk.sv
rtl/common/bhr_fifo_ram_chk.sv
rtl/common/bhr_skid_chk.sv
rtl/common/bhr_rr_arb_chk.sv
rtl/common/bhr_age_matrix_chk.sv
rtl/common/bhr_tester_chk.sv
