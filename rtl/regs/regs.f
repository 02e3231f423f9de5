ok_regs_pkg.sv
ok_regs_recip.sv
ok_regs_commit.sv
ok_regs_state.sv
ok_regs_status.sv
ok_regs_bank.sv
ok_regs.sv
