--binary
--top-module tb_chest_sync
-F ../../../../rtl/common/common.f
../../../../rtl/chest/ok_chest_pkg.sv
../../../../rtl/chest/ok_chest_phasor.sv
../../../../rtl/chest/ok_chest_sync_phase.sv
../../../../rtl/chest/ok_chest_sync.sv
tb_chest_sync.sv
