+incdir+rtl
rtl/cec_adapt_grad.v
rtl/cec_adapt_lane.v
rtl/cec_adapt_source.v
rtl/cec_adapt_exit.v
rtl/cec_adapt.v
dv/sva/cec_adapt_chk.sv
dv/model/cec_model_pkg.sv
dv/model/cec_model.c
dv/model/cec_model_loops.c
dv/model/cec_model_mon.c
dv/unit/adapt/cec_adapt_tb.sv
