# Scheduler at 4 ports, 2-bit port numbers and 7-bit timestamps
[tasks]
queue
edf
bounded

[options]
queue: mode prove
edf: mode prove
bounded: mode bmc
bounded: depth 150

[engines]
queue: abc pdr
edf: abc pdr
bounded: abc bmc3

[script]
queue: read_slang -DCEC_NUM_PORTS=4 -DCEC_PORT_W=2 -DCEC_TS_W=7 -DCEC_FORMAL_QUEUE -DCEC_FORMAL_ASSUME_ROOM -I rtl rtl/cec_sched_port.v rtl/cec_sched_edf.v rtl/cec_sched.v cec_sched_formal.sv --top cec_sched_formal
edf: read_slang -DCEC_NUM_PORTS=4 -DCEC_PORT_W=2 -DCEC_TS_W=7 -DCEC_FORMAL_EDF -DCEC_FORMAL_ASSUME_ROOM -I rtl rtl/cec_sched_port.v rtl/cec_sched_edf.v rtl/cec_sched.v cec_sched_formal.sv --top cec_sched_formal
bounded: read_slang -DCEC_NUM_PORTS=4 -DCEC_PORT_W=2 -DCEC_TS_W=7 -I rtl rtl/cec_sched_port.v rtl/cec_sched_edf.v rtl/cec_sched.v cec_sched_formal.sv --top cec_sched_formal
prep -top cec_sched_formal
flatten
memory_map
opt -fast

[files]
rtl/cec_defs.vh rtl/cec_defs.vh
rtl/cec_sched_port.v rtl/cec_sched_port.v
rtl/cec_sched_edf.v rtl/cec_sched_edf.v
rtl/cec_sched.v rtl/cec_sched.v
cec_sched_formal.sv dv/formal/cec_sched_formal.sv
