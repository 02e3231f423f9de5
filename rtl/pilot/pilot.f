ok_pilot_divide.sv
ok_pilot.sv
