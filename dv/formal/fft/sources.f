--binary
--top-module tb_fft
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/fft/fft.f
-F ../../../rtl/fft/fft_checkers.f
ok_fft_flow.sv
ok_fft_flow_bind.sv
../../unit/fft/tb_fft.sv
../../unit/fft/fft_model.cpp
