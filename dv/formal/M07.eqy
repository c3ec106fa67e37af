# M07: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it)
[gold]
read_verilog -lib rtl/cec_ram_2p.v
read_verilog -Irtl rtl/cec_out_mon.v
prep -top cec_out_mon

[gate]
read_verilog -lib rtl/cec_ram_2p.v
read_verilog -Irtl build/formal/M07/cec_out_mon.v
prep -top cec_out_mon

[collect *]
group *

# eqy's sat strategy is not used, because its base case asks for gate flops
# that are both x and defined, finds no trace and so passes any fault
[strategy pdr]
use sby
engine abc pdr
