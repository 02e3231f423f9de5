ok_cfo_coarse_checker.sv
ok_cfo_coarse_bind.sv
