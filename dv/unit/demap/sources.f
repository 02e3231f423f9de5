--binary
--top-module tb_demap
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/demap/demap.f
-F ../../../rtl/demap/demap_checkers.f
tb_demap.sv
