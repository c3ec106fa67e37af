+incdir+rtl
rtl/cec_ram_2p.v
rtl/cec_sched_port.v
rtl/cec_sched_edf.v
rtl/cec_sched.v
rtl/cec_out_mon.v
dv/sva/cec_sched_chk.sv
dv/sva/cec_out_mon_chk.sv
dv/unit/sched/cec_sched_tb.sv
