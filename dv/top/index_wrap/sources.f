-F ../../tb/top.f
../../tb/tb_tests_index.cpp
../../tb/ok_tb_index_preset.sv
// the index deposit writes three registers from a DPI call between clock edges, never in an edge
-Wno-BLKANDNBLK
