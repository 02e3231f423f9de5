--binary
--top-module tb_fifo
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
tb_fifo_case.sv
tb_fifo.sv
