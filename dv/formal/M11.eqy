# M11: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it)
[gold]
read_verilog -Irtl rtl/cec_sched_edf.v
prep -top cec_sched_edf

[gate]
read_verilog -Irtl build/formal/M11/cec_sched_edf.v
prep -top cec_sched_edf

[collect *]
group *

[strategy sat]
use sat
depth 5
