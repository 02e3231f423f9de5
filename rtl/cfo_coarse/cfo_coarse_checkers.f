ok_cfo_coarse_checker.sv
ok_cfo_coarse_bind.sv
ok_cfo_coarse_pending_checker.sv
ok_cfo_coarse_pending_bind.sv
