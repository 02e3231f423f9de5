ok_packer_checker.sv
ok_packer_bind.sv
