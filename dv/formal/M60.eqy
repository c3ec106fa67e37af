# M60: gold is the RTL, gate is the RTL with the row's mutation (make equiv writes it).
# The extra pair reads and writes only bits past the ends of its vectors.
[gold]
read_verilog -Irtl rtl/cec_adapt_grad.v
prep -top cec_adapt_grad

[gate]
read_verilog -Irtl build/formal/M60/cec_adapt_grad.v
prep -top cec_adapt_grad

# abc merges the identical multipliers of both copies, where SAT has to prove them bit by bit
[strategy pdr]
use sby
engine abc pdr
