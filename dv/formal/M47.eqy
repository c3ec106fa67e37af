# M47: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it)
[gold]
read_verilog -Irtl rtl/cec_mon_square.v
prep -top cec_mon_square

[gate]
read_verilog -Irtl build/formal/M47/cec_mon_square.v
prep -top cec_mon_square

[collect *]
group *

# abc pdr closes this partition in seconds, where SAT induction takes about a minute
[strategy pdr]
use sby
engine abc pdr
