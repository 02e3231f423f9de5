ok_chest_pkg.sv
ok_chest_phasor.sv
ok_chest_rotate.sv
ok_chest_convert.sv
ok_chest_combine.sv
ok_chest_smooth.sv
ok_chest_stats.sv
ok_chest_sync_phase.sv
ok_chest_sync.sv
ok_chest_refresh.sv
ok_chest.sv
