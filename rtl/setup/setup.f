rtl/setup/bhr_ray_setup.sv
rtl/setup/bhr_ray_setup_chk.sv
