--binary
--top-module tb_eq
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/eq/eq.f
-F ../../../rtl/eq/eq_checkers.f
tb_eq.sv
