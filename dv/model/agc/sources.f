--cc
--exe
--build
--top-module ok_model_probe
../test/ok_model_probe.sv
agc_settling.cpp
../../tb/tb_signal.cpp
-F ../model.f
-CFLAGS -std=c++17
