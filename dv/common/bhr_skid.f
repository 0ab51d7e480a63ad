-f rtl/common/common.f
dv/common/bhr_skid_tb.sv
