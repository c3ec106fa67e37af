[options]
mode prove
depth 24
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHECK_POOL -D CEC_POOL_WORDS=64 -D CEC_POOL_ADDR_W=6 -D CEC_BANK_DEPTH=4 -D CEC_BANK_ADDR_W=2 -D CEC_GAP_TIMEOUT=16 -I . cec_ram_1p_free.v cec_row_seq.v cec_coef_store.v cec_coef_store_formal.sv --top cec_coef_store_formal
prep -top cec_coef_store_formal

[files]
rtl/cec_defs.vh
dv/formal/cec_ram_1p_free.v
rtl/cec_row_seq.v
rtl/cec_coef_store.v
dv/formal/cec_coef_store_formal.sv
