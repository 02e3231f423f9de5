--binary
--top-module tb_framer_angle
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
../../../rtl/framer/ok_framer_angle.sv
tb_framer_angle.sv
../cordic/cordic_model.cpp
