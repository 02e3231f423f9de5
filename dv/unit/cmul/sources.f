--binary
--top-module tb_cmul
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
tb_cmul_case.sv
tb_cmul.sv
