ok_fifo_checker.sv
ok_fifo_bind.sv
ok_ram_sp_checker.sv
ok_ram_sp_bind.sv
ok_ram_2p_checker.sv
ok_ram_2p_bind.sv
