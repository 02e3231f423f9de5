ok_pkg.sv
ok_sample_if.sv
ok_ring_rd_if.sv
ok_acq_if.sv
ok_phase_if.sv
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
ok_ram_sp_macro.sv
ok_ram_2p_macro.sv
ok_ram_sp.sv
ok_ram_2p.sv
ok_cmul.sv
ok_fifo.sv
ok_fp16_pkg.sv
ok_fp16_round_pipe.sv
ok_fp16_add_pipe.sv
ok_fp16_mul_pipe.sv
ok_fp16_from_fixed_pipe.sv
ok_fp16_to_fixed_pipe.sv
ok_fp16_compare_pipe.sv
ok_segmented_adder.sv
ok_booth_rows.sv
ok_cordic_prerotate.sv
ok_cordic_iteration.sv
ok_cordic.sv
ok_sincos.sv
