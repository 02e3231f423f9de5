-F ok_ofdm_rx.f
-F common/common_checkers.f
-F regs/regs_checkers.f
-F frontend/frontend_checkers.f
-F detect/detect_checkers.f
-F cfo_coarse/cfo_coarse_checkers.f
-F framer/framer_checkers.f
-F timing/timing_checkers.f
-F fft/fft_checkers.f
-F chest/chest_checkers.f
-F pilot/pilot_checkers.f
-F eq/eq_checkers.f
-F demap/demap_checkers.f
-F packer/packer_checkers.f
-F top/top_checkers.f
