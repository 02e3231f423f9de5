ok_eq_recip.sv
ok_eq_unpack.sv
ok_eq_numerator.sv
ok_eq_rotate.sv
ok_eq_weight.sv
ok_eq.sv
