ok_timing.sv
