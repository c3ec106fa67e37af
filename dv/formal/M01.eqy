# M01: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it)
[gold]
read_verilog -lib rtl/cec_ram_2p.v
read_verilog -Irtl rtl/cec_afe_if.v
prep -top cec_afe_if

[gate]
read_verilog -lib rtl/cec_ram_2p.v
read_verilog -Irtl build/formal/M01/cec_afe_if.v
prep -top cec_afe_if

[collect *]
group *

[strategy sat]
use sat
depth 5
