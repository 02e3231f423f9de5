--cc
--exe
--build
--top-module ok_ofdm_rx
-F ../../../rtl/ok_ofdm_rx_sim.f
../../tb/ok_tb_symbol_tap.sv
../../tb/ok_tb_sync_tap.sv
../../tb/tb_tests.cpp
../../tb/tb_tests_range.cpp
../../tb/tb_tests_regs.cpp
../../tb/tb_tests_loops.cpp
../../tb/tb_tests_sync.cpp
../../tb/tb_env.cpp
../../tb/tb_signal.cpp
../../tb/tb_record.cpp
-F ../../model/model.f
-CFLAGS -std=c++17
-CFLAGS -O1
-CFLAGS -DTB_MODEL
