[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang {root}/rtl/common/ok_pkg.sv {root}/rtl/frontend/ok_frontend_power.sv {gold}/rtl/frontend/ok_frontend_agc.sv {gate_file} {root}/dv/mutants/equivalence/ok_frontend_agc_pair.sv --top ok_frontend_agc_pair
prep -top ok_frontend_agc_pair
