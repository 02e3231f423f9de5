ok_timing_bank.sv
ok_timing_path.sv
ok_timing.sv
