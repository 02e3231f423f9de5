-F ../../tb/top.f
../../tb/tb_tests_sync_random.cpp
