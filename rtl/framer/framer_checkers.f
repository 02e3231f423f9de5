ok_framer_checker.sv
ok_framer_feeder_checker.sv
ok_framer_bind.sv
ok_framer_feeder_bind.sv
