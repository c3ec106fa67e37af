# M55: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it).
# Both sit behind the engine's reset. The paired flag differs from reset until
# the first slot, so it is left unmatched and proved by its effect on the outputs.
[gold]
read_verilog -Irtl rtl/cec_row_seq.v dv/formal/cec_row_seq_ctx.v
prep -top cec_row_seq_ctx
flatten

[gate]
read_verilog -Irtl build/formal/M55/cec_row_seq.v dv/formal/cec_row_seq_ctx.v
prep -top cec_row_seq_ctx
flatten

[match *]
gold-nomatch u_seq.paired_reg
gate-nomatch u_seq.paired_reg
gold-nomatch started
gate-nomatch started

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
