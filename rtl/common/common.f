ok_pkg.sv
ok_sample_if.sv
ok_ring_rd_if.sv
ok_acq_if.sv
ok_phase_if.sv
ok_fine_if.sv
ok_corr_if.sv
ok_timing_if.sv
ok_tap_if.sv
ok_job_if.sv
ok_bin_if.sv
ok_store_rd_if.sv
ok_pilot_if.sv
ok_symbol_if.sv
ok_llr_if.sv
ok_cfg_if.sv
ok_status_if.sv
