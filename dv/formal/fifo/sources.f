--binary
--top-module tb_fifo
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
ok_fifo_order.sv
ok_fifo_order_bind.sv
../../unit/fifo/tb_fifo_case.sv
../../unit/fifo/tb_fifo.sv
