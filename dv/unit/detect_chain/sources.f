--binary
--top-module ok_detect_chain_tb
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/frontend/frontend.f
-F ../../../rtl/frontend/frontend_checkers.f
-F ../../../rtl/detect/detect.f
-F ../../../rtl/detect/detect_checkers.f
-F ../../../rtl/cfo_coarse/cfo_coarse.f
-F ../../../rtl/cfo_coarse/cfo_coarse_checkers.f
ok_detect_chain_tb.sv
