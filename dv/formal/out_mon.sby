[options]
mode prove
depth 12
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -D CEC_OUT_FIFO_DEPTH=16 -D CEC_OUT_FIFO_AW=4 -I . cec_ram_2p_keep.v cec_out_mon.v cec_out_mon_formal.sv --top cec_out_mon_formal
prep -top cec_out_mon_formal

[files]
rtl/cec_defs.vh
dv/formal/cec_ram_2p_keep.v
rtl/cec_out_mon.v
dv/formal/cec_out_mon_formal.sv
