--binary
--top-module ok_detect_bank_tb
-F ../../../../rtl/common/common.f
-F ../../../../rtl/common/common_checkers.f
../../../../rtl/regs/ok_regs_pkg.sv
../../../../rtl/regs/ok_regs_state.sv
-F ../../../../rtl/detect/detect.f
-F ../../../../rtl/detect/detect_checkers.f
ok_detect_bank_tb.sv
