ok_pilot_recip.sv
ok_pilot_product.sv
ok_pilot_phase.sv
ok_pilot_loop.sv
ok_pilot.sv
