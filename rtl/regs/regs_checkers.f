ok_regs_checker.sv
ok_regs_bind.sv
