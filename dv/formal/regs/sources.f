--cc --exe --build
--top-module tb_regs_top
-F ../../../rtl/common/common.f
-F ../../../rtl/regs/regs.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/regs/regs_checkers.f
../../unit/regs/tb_regs.vlt
ok_regs_banks.sv
ok_regs_banks_bind.sv
../../unit/regs/tb_regs_top.sv
../../unit/regs/tb_regs.cpp
../../unit/regs/regs_model.cpp
