-f dv/common/bhr_age_matrix.f
dv/formal/bhr_ref_age_list.sv
dv/formal/bhr_age_matrix_sva.sv
