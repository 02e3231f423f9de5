ok_cfo_coarse.sv
