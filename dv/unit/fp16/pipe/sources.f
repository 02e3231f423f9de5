--binary
--top-module tb_fp16_pipe
-F ../../../../rtl/common/common.f
-F ../../../../rtl/common/common_checkers.f
tb_fp16_pipe_binary_case.sv
tb_fp16_pipe_from_fixed_case.sv
tb_fp16_pipe_to_fixed_case.sv
tb_fp16_pipe.sv
