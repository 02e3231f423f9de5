-F ../../tb/top.f
../../tb/tb_tests_stress.cpp
