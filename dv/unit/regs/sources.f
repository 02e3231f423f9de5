--cc --exe --build
--top-module tb_regs_top
-F ../../../rtl/common/common.f
-F ../../../rtl/regs/regs.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/regs/regs_checkers.f
tb_regs.vlt
tb_regs_top.sv
tb_regs.cpp
regs_model.cpp
