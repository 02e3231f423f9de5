ok_packer.sv
