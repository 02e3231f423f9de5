-F common/common.f
-F regs/regs.f
-F frontend/frontend.f
-F detect/detect.f
-F cfo_coarse/cfo_coarse.f
-F framer/framer.f
-F timing/timing.f
-F fft/fft.f
-F chest/chest.f
-F pilot/pilot.f
-F eq/eq.f
-F demap/demap.f
-F packer/packer.f
top/ok_ofdm_rx.sv
