--binary
--top-module tb_chest
-F ../../../rtl/common/common.f
-F ../../../rtl/chest/chest.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/chest/chest_checkers.f
tb_chest.sv
