ok_detect_checker.sv
ok_detect_bind.sv
