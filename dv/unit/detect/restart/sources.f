--binary
--top-module ok_detect_tb
-F ../../../../rtl/common/common.f
-F ../../../../rtl/common/common_checkers.f
-F ../../../../rtl/detect/detect.f
-F ../../../../rtl/detect/detect_checkers.f
../ok_detect_tb.sv
