--binary
--top-module ok_cfo_coarse_tb
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/cfo_coarse/cfo_coarse.f
-F ../../../rtl/cfo_coarse/cfo_coarse_checkers.f
ok_cfo_coarse_tb.sv
