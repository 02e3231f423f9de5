--binary
--top-module tb_sincos
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
tb_sincos_case.sv
tb_sincos.sv
