ok_frontend_dc.sv
ok_frontend_power.sv
ok_frontend_agc.sv
ok_frontend_tap.sv
ok_frontend_port.sv
ok_frontend_ring.sv
ok_frontend.sv
