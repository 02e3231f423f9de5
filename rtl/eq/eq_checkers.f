ok_eq_checker.sv
ok_eq_bind.sv
