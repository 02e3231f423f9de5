--cc
--exe
--build
--top-module ok_ofdm_rx
-F ../../rtl/ok_ofdm_rx_sim.f
ok_tb_symbol_tap.sv
ok_tb_sync_tap.sv
ok_tb_ring_poison.sv
tb_tests.cpp
tb_tests_range.cpp
tb_tests_regs.cpp
tb_tests_loops.cpp
tb_tests_acq.cpp
tb_tests_rearm.cpp
tb_tests_corners.cpp
tb_tests_sync.cpp
tb_tests_sync_static_residual.cpp
tb_tests_sync_pass.cpp
tb_tests_alias.cpp
tb_sync.cpp
tb_env.cpp
tb_signal.cpp
tb_record.cpp
-F ../model/model.f
-CFLAGS -std=c++17
-CFLAGS -O1
-CFLAGS -DTB_MODEL
