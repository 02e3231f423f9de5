ok_pilot_checker.sv
ok_pilot_bind.sv
