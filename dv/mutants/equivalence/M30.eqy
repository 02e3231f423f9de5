[gold]
read_slang {root}/rtl/common/ok_pkg.sv {root}/rtl/frontend/ok_frontend_power.sv {gold}/rtl/frontend/ok_frontend_agc.sv --top ok_frontend_agc
prep -top ok_frontend_agc

[gate]
read_slang {root}/rtl/common/ok_pkg.sv {root}/rtl/frontend/ok_frontend_power.sv {gate}/rtl/frontend/ok_frontend_agc.sv --top ok_frontend_agc
prep -top ok_frontend_agc

# the magnitude is a cut point that hides its relation to the sign of step_db
[match ok_frontend_agc]
gold-nomatch step_magnitude
gate-nomatch step_magnitude

[strategy sby]
use sby
depth 5
engine smtbmc yices
