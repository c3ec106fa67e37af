+incdir+rtl
rtl/cec_adapt.v
rtl/cec_adapt_exit.v
rtl/cec_adapt_grad.v
rtl/cec_adapt_lane.v
rtl/cec_adapt_source.v
rtl/cec_afe_if.v
rtl/cec_coef_store.v
rtl/cec_ctrl.v
rtl/cec_ctrl_admit.v
rtl/cec_ctrl_admit_active.v
rtl/cec_ctrl_admit_entries.v
rtl/cec_ctrl_admit_eval.v
rtl/cec_ctrl_admit_load.v
rtl/cec_ctrl_admit_ports.v
rtl/cec_ctrl_admit_tables.v
rtl/cec_ctrl_apb.v
rtl/cec_ctrl_div.v
rtl/cec_ctrl_tree.v
rtl/cec_fb_capture.v
rtl/cec_fb_phase.v
rtl/cec_fb_slicer.v
rtl/cec_fb_state.v
rtl/cec_ff_array.v
rtl/cec_ff_lane_group.v
rtl/cec_ff_sum.v
rtl/cec_hist_store.v
rtl/cec_loops.v
rtl/cec_loops_update.v
rtl/cec_mon.v
rtl/cec_mon_phase.v
rtl/cec_mon_power.v
rtl/cec_mon_square.v
rtl/cec_mon_state.v
rtl/cec_out_mon.v
rtl/cec_ram_1p.v
rtl/cec_ram_2p.v
rtl/cec_row_seq.v
rtl/cec_sched.v
rtl/cec_sched_edf.v
rtl/cec_sched_port.v
rtl/cec_top.v
