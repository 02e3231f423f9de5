ok_fft_checker.sv
ok_fft_bind.sv
