--binary
--top-module tb_packer
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/packer/packer.f
-F ../../../rtl/packer/packer_checkers.f
ok_packer_stream.sv
ok_packer_stream_bind.sv
../../unit/packer/tb_packer.sv
