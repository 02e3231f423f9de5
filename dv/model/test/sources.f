--cc
--exe
--build
--top-module ok_model_probe
ok_model_probe.sv
model_test.cpp
-F ../model.f
-CFLAGS -std=c++17
