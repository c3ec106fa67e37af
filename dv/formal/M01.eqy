# M01: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it).
# The block buffer is a black box, so its read address is compared as an output
# of the logic in front of it and the per-port state never enters the proof.
[gold]
read_verilog -lib rtl/cec_ram_2p.v
read_verilog -Irtl rtl/cec_afe_if.v
prep -top cec_afe_if
memory_map
opt_clean

[gate]
read_verilog -lib rtl/cec_ram_2p.v
read_verilog -Irtl build/formal/M01/cec_afe_if.v
prep -top cec_afe_if
memory_map
opt_clean

# eqy's sat strategy is not used, because its base case asks for gate flops
# that are both x and defined, finds no trace and so passes any fault
[strategy pdr]
use sby
engine abc pdr
