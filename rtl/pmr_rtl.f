+incdir+rtl/include
rtl/common/pmr_sync_bit.v
rtl/common/pmr_reset_sync.v
rtl/cal/pmr_cal_counter.v
rtl/cal/pmr_cal_ctrl.v
rtl/cal/pmr_tone_mon.v
rtl/table/pmr_lin_merge.v
rtl/table/pmr_lin_builder.v
rtl/table/pmr_table_ram.v
rtl/table/pmr_table.v
rtl/step/pmr_stepper.v
rtl/step/pmr_pi_out.v
rtl/ctrl/pmr_move_mux.v
rtl/ctrl/pmr_wdog_count.v
rtl/ctrl/pmr_watchdog.v
rtl/ctrl/pmr_boot_cal.v
rtl/ctrl/pmr_boot_train.v
rtl/ctrl/pmr_boot_seq.v
rtl/ctrl/pmr_recovery.v
rtl/ctrl/pmr_reg_config.v
rtl/ctrl/pmr_reg_status.v
rtl/ctrl/pmr_apb_regs.v
rtl/train/pmr_match_count.v
rtl/train/pmr_train_port.v
rtl/train/pmr_run_search.v
rtl/train/pmr_sweep_seq.v
rtl/train/pmr_lane_moves.v
rtl/train/pmr_wl_engine.v
rtl/train/pmr_eye_trainer.v
rtl/track/pmr_track_ram.v
rtl/track/pmr_window_ctrl.v
rtl/track/pmr_track_moves.v
rtl/track/pmr_track_fetch.v
rtl/track/pmr_track_probe.v
rtl/track/pmr_track_acc.v
rtl/track/pmr_track_lane.v
rtl/track/pmr_track_seq.v
rtl/track/pmr_drift_tracker.v
rtl/top/pmr_top.v
