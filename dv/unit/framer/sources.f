--binary
--top-module tb_framer
-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_checkers.f
-F ../../../rtl/framer/framer.f
-F ../../../rtl/framer/framer_checkers.f
tb_framer_pkg.sv
tb_framer_ring.sv
tb_framer.sv
