+incdir+rtl
rtl/cec_ram_1p.v
rtl/cec_row_seq.v
rtl/cec_coef_store.v
dv/sva/cec_coef_store_chk.sv
dv/unit/coef_store/cec_coef_store_tb.sv
