--binary
--top-module tb_cordic
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
tb_cordic_case.sv
tb_cordic.sv
cordic_model.cpp
