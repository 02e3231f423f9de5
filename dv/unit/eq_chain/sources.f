--binary
--top-module tb_eq_chain
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/pilot/pilot.f
-F ../../../rtl/eq/eq.f
-F ../../../rtl/demap/demap.f
-F ../../../rtl/packer/packer.f
-F ../../../rtl/pilot/pilot_checkers.f
-F ../../../rtl/eq/eq_checkers.f
-F ../../../rtl/demap/demap_checkers.f
-F ../../../rtl/packer/packer_checkers.f
tb_eq_chain.sv
