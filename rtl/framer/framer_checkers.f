ok_framer_checker.sv
ok_framer_bind.sv
