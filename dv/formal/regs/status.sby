[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
prove: smtbmc yices

[script]
read_slang -D FORMAL --top ok_regs_status_formal ok_pkg.sv ok_status_if.sv ok_regs_pkg.sv ok_regs_status.sv ok_regs_status_formal.sv
prep -top ok_regs_status_formal
opt -fast

[files]
../../../rtl/common/ok_pkg.sv
../../../rtl/common/ok_status_if.sv
../../../rtl/regs/ok_regs_pkg.sv
../../../rtl/regs/ok_regs_status.sv
ok_regs_status_formal.sv
