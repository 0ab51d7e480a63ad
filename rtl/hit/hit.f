rtl/hit/bhr_hit_pkg.sv
rtl/hit/bhr_hit_arb.sv
rtl/hit/bhr_hit_pick.sv
rtl/hit/bhr_hit_update.sv
rtl/hit/bhr_hit_out_queue.sv
rtl/hit/bhr_hit_cand.sv
rtl/hit/bhr_hit_result.sv
rtl/hit/bhr_hit.sv
rtl/hit/bhr_hit_chk.sv
rtl/hit/bhr_hit_update_chk.sv
rtl/hit/bhr_hit_cand_chk.sv
rtl/hit/bhr_hit_result_chk.sv
rtl/hit/bhr_hit_out_queue_chk.sv
