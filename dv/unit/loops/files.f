+incdir+rtl
rtl/cec_ram_2p.v
rtl/cec_loops_update.v
rtl/cec_loops.v
dv/sva/cec_loops_chk.sv
dv/unit/loops/cec_loops_tb.sv
dv/model/cec_model_loops.c
