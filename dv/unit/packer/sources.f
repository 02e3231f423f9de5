--binary
--top-module tb_packer
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/packer/packer.f
-F ../../../rtl/packer/packer_checkers.f
tb_packer.sv
