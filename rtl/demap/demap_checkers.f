ok_demap_checker.sv
ok_demap_bind.sv
