rtl/amq_pkg.sv
rtl/amq_preset_pkg.sv
rtl/amq_sample_if.sv
rtl/amq_eq_if.sv
rtl/amq_dec_if.sv
rtl/amq_ctrl_if.sv
rtl/amq_cell_if.sv
rtl/amq_reg_if.sv
rtl/amq_fe_agc.sv
rtl/amq_fe_run.sv
rtl/amq_fe_blw.sv
rtl/amq_fe.sv
rtl/amq_ffe_coef.sv
rtl/amq_ffe_history.sv
rtl/amq_ffe_lms.sv
rtl/amq_ffe.sv
rtl/amq_rfi_sine.sv
rtl/amq_rfi_nco.sv
rtl/amq_rfi_weight.sv
rtl/amq_rfi_lock.sv
rtl/amq_rfi_cell.sv
rtl/amq_rfi_pair.sv
rtl/amq_rfi.sv
rtl/amq_acq_whiten_pkg.sv
rtl/amq_acq_window.sv
rtl/amq_acq_lane.sv
rtl/amq_acq_power.sv
rtl/amq_acq_peak.sv
rtl/amq_acq.sv
rtl/amq_dfe_coef.sv
rtl/amq_dfe_erasure.sv
rtl/amq_dfe_mse.sv
rtl/amq_dfe_order.sv
rtl/amq_dfe.sv
rtl/amq_tr_detector.sv
rtl/amq_tr_loop.sv
rtl/amq_tr_limiter.sv
rtl/amq_tr.sv
rtl/amq_seq_activity.sv
rtl/amq_seq_prune.sv
rtl/amq_seq.sv
rtl/amq_regs_map.sv
rtl/amq_regs_sticky.sv
rtl/amq_regs_shadow.sv
rtl/amq_regs.sv
rtl/amq_eq.sv
