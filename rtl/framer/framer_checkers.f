ok_framer_checker.sv
ok_framer_feeder_checker.sv
ok_framer_sync_checker.sv
ok_framer_bind.sv
ok_framer_feeder_bind.sv
ok_framer_sync_bind.sv
