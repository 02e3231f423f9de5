--binary
--top-module tb_timing
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/timing/timing.f
-F ../../../rtl/timing/timing_checkers.f
tb_timing.sv
