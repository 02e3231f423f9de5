ok_fft_pkg.sv
ok_fft_twiddle_rom.sv
ok_fft_round.sv
ok_fft_multiply.sv
ok_fft_eighth_multiply.sv
ok_fft_twiddle.sv
ok_fft_delay_reg.sv
ok_fft_delay_ram.sv
ok_fft_butterfly.sv
ok_fft_pair.sv
ok_fft_engine.sv
ok_fft_reorder.sv
ok_fft.sv
