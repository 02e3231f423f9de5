[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 64
reach: vcd off

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ok_regs_formal ok_pkg.sv ok_regs_pkg.sv ok_regs_recip.sv ok_regs_commit.sv ok_regs_state.sv ok_regs_banks.sv ok_regs_formal.sv
prep -top ok_regs_formal
memory_map
opt -fast

[files]
../../../rtl/common/ok_pkg.sv
../../../rtl/regs/ok_regs_pkg.sv
../../../rtl/regs/ok_regs_recip.sv
../../../rtl/regs/ok_regs_commit.sv
../../../rtl/regs/ok_regs_state.sv
ok_regs_banks.sv
ok_regs_formal.sv
