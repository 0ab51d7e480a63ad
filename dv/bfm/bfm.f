dv/bfm/bhr_bfm_pkg.sv
dv/bfm/bhr_ray_bfm.sv
dv/bfm/bhr_hit_sink.sv
dv/bfm/bhr_axi_mem_bfm.sv
dv/bfm/bhr_apb_bfm.sv
