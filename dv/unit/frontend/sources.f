--binary
--top-module ok_frontend_tb
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/frontend/frontend.f
-F ../../../rtl/frontend/frontend_checkers.f
ok_frontend_tb.sv
