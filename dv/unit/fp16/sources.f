--binary
--top-module tb_fp16
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
tb_fp16_binary_case.sv
tb_fp16_from_fixed_case.sv
tb_fp16_to_fixed_case.sv
tb_fp16.sv
