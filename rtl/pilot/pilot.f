ok_pilot_divide.sv
ok_pilot_bands.sv
ok_pilot_loop.sv
ok_pilot.sv
