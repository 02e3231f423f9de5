--binary
--top-module tb_ram
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
tb_ram_sp_case.sv
tb_ram_2p_case.sv
tb_ram.sv
