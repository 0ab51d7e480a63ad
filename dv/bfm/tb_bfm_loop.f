-f dv/model/model.f
-f dv/bfm/bfm.f
dv/bfm/tb_bfm_loop.sv
