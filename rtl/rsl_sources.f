// Design sources shared by both builds
rtl/pkg/rsl_pkg.sv
rtl/pkg/rsl_bw_pkg.sv
rtl/pkg/rsl_bw_tables.sv
rtl/if/rsl_beat_if.sv
rtl/if/rsl_coef_if.sv
rtl/if/rsl_align_if.sv
rtl/if/rsl_csr_if.sv
rtl/if/rsl_trim_if.sv
rtl/if/rsl_stats_if.sv
rtl/if/rsl_sysref_if.sv
rtl/if/rsl_cal_skew_if.sv
rtl/if/rsl_cal_arith_if.sv
rtl/if/rsl_cal_tap_if.sv
rtl/lib/rsl_sync.sv
rtl/core/rsl_corr_lane.sv
rtl/core/rsl_correction.sv
rtl/core/rsl_framer.sv
rtl/lib/rsl_dc_ram.sv
rtl/core/rsl_ingress_wr.sv
rtl/core/rsl_ingress_rd.sv
rtl/core/rsl_ingress.sv
rtl/core/rsl_skew_monitor.sv
rtl/core/rsl_reg_counter.sv
rtl/core/rsl_irq_reg.sv
rtl/core/rsl_apb_config.sv
rtl/core/rsl_apb_regs.sv
rtl/core/rsl_sysref_capture.sv
rtl/core/rsl_timebase.sv
rtl/core/rsl_align_setup.sv
rtl/core/rsl_align_fsm.sv
rtl/core/rsl_trim_ctrl.sv
rtl/lib/rsl_mult.sv
rtl/core/rsl_taper_rom.sv
rtl/core/rsl_stats_acc.sv
rtl/core/rsl_stats_ramp.sv
rtl/core/rsl_stats_lane.sv
rtl/core/rsl_stats_window.sv
rtl/core/rsl_stats_drift.sv
rtl/core/rsl_stats_engine.sv
rtl/core/rsl_qualifier.sv
rtl/core/rsl_cal_mult.sv
rtl/core/rsl_cal_bw_mult.sv
rtl/core/rsl_cal_wide.sv
rtl/core/rsl_cal_gears.sv
rtl/core/rsl_cal_skew.sv
rtl/core/rsl_cal_stop.sv
rtl/core/rsl_cal_update.sv
rtl/core/rsl_cal_apply.sv
rtl/core/rsl_cal_lags.sv
rtl/pkg/rsl_bw_back_pkg.sv
rtl/core/rsl_cal_bw_direction.sv
rtl/core/rsl_cal_bw_prep.sv
rtl/core/rsl_cal_bw_jobs.sv
rtl/core/rsl_cal_bw_operands.sv
rtl/core/rsl_cal_bw_turns.sv
rtl/core/rsl_cal_bw_back.sv
rtl/core/rsl_cal_share.sv
rtl/core/rsl_cal_bandwidth.sv
rtl/core/rsl_cal_sets.sv
rtl/core/rsl_cal_sequencer.sv
rtl/core/rsl_cal_bw_front.sv
rtl/core/rsl_top.sv
