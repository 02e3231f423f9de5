ok_timing_checker.sv
ok_timing_bind.sv
