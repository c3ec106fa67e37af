# Scheduler at 2 and 4 ports with narrow port numbers and 7- and 6-bit timestamps
[tasks]
queue
edf

[options]
queue: mode bmc
queue: depth 88
edf: mode bmc
edf: depth 40

[engines]
# Signal correspondence and two rewrites shrink the AIG before BMC, and
# CaDiCaL solves the frames faster than ABC's default solver
queue: abc scorr; dc2; dc2; bmc3 -c
edf: abc scorr; dc2; dc2; bmc3 -c

[script]
queue: read_slang -DCEC_NUM_PORTS=2 -DCEC_PORT_W=1 -DCEC_TS_W=7 -DCEC_FORMAL_QUEUE -I rtl rtl/cec_ram_2p.v rtl/cec_sched_port.v rtl/cec_sched_edf.v rtl/cec_sched.v cec_sched_formal.sv --top cec_sched_formal
edf: read_slang -DCEC_NUM_PORTS=4 -DCEC_PORT_W=2 -DCEC_TS_W=6 -DCEC_FORMAL_EDF -I rtl rtl/cec_ram_2p.v rtl/cec_sched_port.v rtl/cec_sched_edf.v rtl/cec_sched.v cec_sched_formal.sv --top cec_sched_formal
prep -top cec_sched_formal
flatten
memory_map
opt -fast

# The AIGER writer rejects the x bits that techmap leaves in mux arms no index
# reaches, so they become free values, which can only add behaviours
techmap
opt -fast
setundef -anyseq

[files]
rtl/cec_defs.vh rtl/cec_defs.vh
rtl/cec_ram_2p.v rtl/cec_ram_2p.v
rtl/cec_sched_port.v rtl/cec_sched_port.v
rtl/cec_sched_edf.v rtl/cec_sched_edf.v
rtl/cec_sched.v rtl/cec_sched.v
cec_sched_formal.sv dv/formal/cec_sched_formal.sv
