ok_frontend_checker.sv
ok_frontend_bind.sv
