# Age matrix proofs

[tasks]
n4
n5
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 16
timeout 300

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
n4: read_slang bhr_ref_age_list.sv bhr_age_matrix.sv bhr_age_matrix_formal.sv --top bhr_age_matrix_formal -G N=4
n5: read_slang bhr_ref_age_list.sv bhr_age_matrix.sv bhr_age_matrix_formal.sv --top bhr_age_matrix_formal -G N=5
cover: read_slang bhr_ref_age_list.sv bhr_age_matrix.sv bhr_age_matrix_formal.sv --top bhr_age_matrix_formal -G N=4
prep -top bhr_age_matrix_formal
memory_map
opt -fast

[files]
dv/formal/bhr_ref_age_list.sv
rtl/common/bhr_age_matrix.sv
dv/formal/bhr_age_matrix_formal.sv
