[options]
mode cover
depth 40
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -D CHECK_COVER -D CEC_NUM_PORTS=3 -D CEC_PORT_W=2 -D CEC_POOL_WORDS=256 -I . cec_ram_2p_regs.v cec_ctrl_div_free.v cec_ctrl_tree.v cec_ctrl_admit.v cec_ctrl_admit_active.v cec_ctrl_admit_entries.v cec_ctrl_admit_eval.v cec_ctrl_admit_load.v cec_ctrl_admit_ports.v cec_ctrl_admit_tables.v cec_ctrl_admit_formal.sv --top cec_ctrl_admit_formal
prep -top cec_ctrl_admit_formal
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/cec_defs.vh
dv/formal/cec_ram_2p_regs.v
dv/formal/cec_ctrl_div_free.v
rtl/cec_ctrl_tree.v
rtl/cec_ctrl_admit.v
rtl/cec_ctrl_admit_active.v
rtl/cec_ctrl_admit_entries.v
rtl/cec_ctrl_admit_eval.v
rtl/cec_ctrl_admit_load.v
rtl/cec_ctrl_admit_ports.v
rtl/cec_ctrl_admit_tables.v
dv/formal/cec_ctrl_admit_formal.sv
