--binary
--top-module tb_pilot
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/pilot/pilot.f
-F ../../../rtl/pilot/pilot_checkers.f
tb_pilot.sv
