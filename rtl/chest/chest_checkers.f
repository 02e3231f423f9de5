ok_chest_checker.sv
ok_chest_bind.sv
