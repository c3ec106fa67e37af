# Feedback unit, feedback state and loops queue at 4 ports
[tasks]
bounded

[options]
bounded: mode bmc
bounded: depth 80

[engines]
bounded: abc scorr; dc2; dc2; bmc3 -c

[script]
read_slang -DCEC_NUM_PORTS=4 -I rtl rtl/cec_ram_2p.v rtl/cec_fb_state.v rtl/cec_fb_capture.v rtl/cec_fb_phase.v rtl/cec_fb_slicer.v rtl/cec_loops_update.v rtl/cec_loops.v cec_fb_formal.sv --top cec_fb_formal
prep -top cec_fb_formal
flatten
cutpoint t:$mul r:A_WIDTH>=6 %i r:B_WIDTH>=6 %i
opt_clean
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/cec_defs.vh rtl/cec_defs.vh
rtl/cec_ram_2p.v rtl/cec_ram_2p.v
rtl/cec_fb_state.v rtl/cec_fb_state.v
rtl/cec_fb_capture.v rtl/cec_fb_capture.v
rtl/cec_fb_phase.v rtl/cec_fb_phase.v
rtl/cec_fb_slicer.v rtl/cec_fb_slicer.v
rtl/cec_loops_update.v rtl/cec_loops_update.v
rtl/cec_loops.v rtl/cec_loops.v
cec_fb_formal.sv dv/formal/cec_fb_formal.sv
