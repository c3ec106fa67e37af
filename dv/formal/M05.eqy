# M05: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it).
# Both sit in the scheduler's context. The due flags differ while their entry
# is empty, so they are left unmatched and proved by their effect on the outputs.
[gold]
read_verilog -Irtl rtl/cec_sched_port.v dv/formal/cec_sched_port_ctx.v
prep -top cec_sched_port_ctx
flatten

[gate]
read_verilog -Irtl build/formal/M05/cec_sched_port.v dv/formal/cec_sched_port_ctx.v
prep -top cec_sched_port_ctx
flatten

[match *]
gold-nomatch *due*
gate-nomatch *due*
gold-nomatch u_port.count_reg
gate-nomatch u_port.count_reg
gold-nomatch u_port.pop
gate-nomatch u_port.pop
gold-nomatch u_port.rst
gate-nomatch u_port.rst
gold-nomatch *has_block
gate-nomatch *has_block
gold-nomatch started
gate-nomatch started

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
