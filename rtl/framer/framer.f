ok_framer_pkg.sv
ok_framer_sincos_table.sv
ok_framer_derotator.sv
ok_framer_distance.sv
ok_framer_phase_eval.sv
ok_framer_angle.sv
ok_framer_fine.sv
ok_framer_fft_feeder.sv
ok_framer_sync_read.sv
ok_framer_lag_sum.sv
ok_framer_window_sum.sv
ok_framer_corr_feeder.sv
ok_framer_acq.sv
ok_framer_sync.sv
ok_framer_correction.sv
ok_framer_slot.sv
ok_framer_window.sv
ok_framer_plan_end.sv
ok_framer_rearm.sv
ok_framer_handover.sv
ok_framer_plan.sv
ok_framer.sv
