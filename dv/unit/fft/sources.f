--binary
--top-module tb_fft
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/fft/fft.f
-F ../../../rtl/fft/fft_checkers.f
tb_fft.sv
fft_model.cpp
