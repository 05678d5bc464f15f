// Checker modules and their bind files, for simulation and lint only
rtl/check/rsl_chk_start.sv
rtl/check/rsl_apb_regs_chk.sv
rtl/check/rsl_apb_regs_bind.sv
rtl/check/rsl_correction_chk.sv
rtl/check/rsl_corr_lane_chk.sv
rtl/check/rsl_correction_bind.sv
rtl/check/rsl_framer_chk.sv
rtl/check/rsl_framer_bind.sv
rtl/check/rsl_ingress_chk.sv
rtl/check/rsl_ingress_bind.sv
rtl/check/rsl_skew_monitor_chk.sv
rtl/check/rsl_skew_monitor_bind.sv
rtl/check/rsl_align_chk.sv
rtl/check/rsl_sysref_chk.sv
rtl/check/rsl_align_bind.sv
rtl/check/rsl_trim_ctrl_chk.sv
rtl/check/rsl_trim_ctrl_bind.sv
rtl/check/rsl_stats_engine_chk.sv
rtl/check/rsl_stats_engine_bind.sv
rtl/check/rsl_stats_drift_chk.sv
rtl/check/rsl_stats_drift_bind.sv
rtl/check/rsl_cal_chk.sv
rtl/check/rsl_cal_sets_chk.sv
rtl/check/rsl_cal_skew_chk.sv
rtl/check/rsl_cal_stop_chk.sv
rtl/check/rsl_cal_apply_chk.sv
rtl/check/rsl_cal_bind.sv
rtl/check/rsl_cal_stop_bind.sv
rtl/check/rsl_cal_bandwidth_chk.sv
rtl/check/rsl_cal_bandwidth_bind.sv
rtl/check/rsl_cal_bw_back_chk.sv
rtl/check/rsl_cal_bw_back_bind.sv
rtl/check/rsl_qualifier_chk.sv
rtl/check/rsl_qualifier_bind.sv
rtl/check/rsl_cal_bw_front_chk.sv
rtl/check/rsl_cal_bw_front_bind.sv
rtl/check/rsl_top_chk.sv
rtl/check/rsl_top_bind.sv
rtl/check/rsl_formal_props.sv
rtl/check/rsl_formal_bind.sv
