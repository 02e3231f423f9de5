ok_cfo_coarse_pending.sv
ok_cfo_coarse.sv
