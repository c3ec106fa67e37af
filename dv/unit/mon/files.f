+incdir+rtl
rtl/cec_ram_2p.v
rtl/cec_mon_square.v
rtl/cec_mon_power.v
rtl/cec_mon_phase.v
rtl/cec_mon_state.v
rtl/cec_mon.v
dv/sva/cec_mon_chk.sv
dv/unit/mon/cec_mon_tb.sv
