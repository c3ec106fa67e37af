# M17: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it)
[gold]
read_verilog -lib rtl/cec_ram_1p.v
read_verilog -Irtl rtl/cec_hist_store.v
prep -top cec_hist_store

[gate]
read_verilog -lib rtl/cec_ram_1p.v
read_verilog -Irtl build/formal/M17/cec_hist_store.v
prep -top cec_hist_store

[collect *]
group *

[strategy sat]
use sat
depth 5
