ok_demap.sv
