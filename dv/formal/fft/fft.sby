[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 40
reach: vcd off

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top ok_fft_formal -F common.f -F fft.f ok_fft_flow.sv ok_fft_formal.sv
prep -top ok_fft_formal
memory_map
opt -fast

[files]
../../../rtl/common/common.f
../../../rtl/fft/fft.f
../../../rtl/common/ok_pkg.sv
../../../rtl/common/ok_sample_if.sv
../../../rtl/common/ok_ring_rd_if.sv
../../../rtl/common/ok_acq_if.sv
../../../rtl/common/ok_phase_if.sv
../../../rtl/common/ok_corr_if.sv
../../../rtl/common/ok_timing_if.sv
../../../rtl/common/ok_tap_if.sv
../../../rtl/common/ok_job_if.sv
../../../rtl/common/ok_bin_if.sv
../../../rtl/common/ok_store_rd_if.sv
../../../rtl/common/ok_pilot_if.sv
../../../rtl/common/ok_symbol_if.sv
../../../rtl/common/ok_llr_if.sv
../../../rtl/common/ok_cfg_if.sv
../../../rtl/common/ok_status_if.sv
../../../rtl/common/ok_ram_sp_macro.sv
../../../rtl/common/ok_ram_2p_macro.sv
../../../rtl/common/ok_ram_sp.sv
../../../rtl/common/ok_ram_2p.sv
../../../rtl/common/ok_cmul.sv
../../../rtl/common/ok_fifo.sv
../../../rtl/common/ok_fp16_pkg.sv
../../../rtl/common/ok_fp16_round_pipe.sv
../../../rtl/common/ok_fp16_add_pipe.sv
../../../rtl/common/ok_fp16_mul_pipe.sv
../../../rtl/common/ok_fp16_from_fixed_pipe.sv
../../../rtl/common/ok_fp16_to_fixed_pipe.sv
../../../rtl/common/ok_fp16_compare_pipe.sv
../../../rtl/common/ok_segmented_adder.sv
../../../rtl/common/ok_booth_rows.sv
../../../rtl/common/ok_cordic_prerotate.sv
../../../rtl/common/ok_cordic_iteration.sv
../../../rtl/common/ok_cordic.sv
../../../rtl/common/ok_sincos.sv
../../../rtl/fft/ok_fft_pkg.sv
../../../rtl/fft/ok_fft_twiddle_rom.sv
../../../rtl/fft/ok_fft_twiddle.sv
../../../rtl/fft/ok_fft_delay_reg.sv
../../../rtl/fft/ok_fft_delay_ram.sv
../../../rtl/fft/ok_fft_butterfly.sv
../../../rtl/fft/ok_fft_round.sv
../../../rtl/fft/ok_fft_multiply.sv
../../../rtl/fft/ok_fft_eighth_multiply.sv
../../../rtl/fft/ok_fft_pair.sv
../../../rtl/fft/ok_fft_engine.sv
../../../rtl/fft/ok_fft_reorder.sv
../../../rtl/fft/ok_fft.sv
ok_fft_flow.sv
ok_fft_formal.sv
