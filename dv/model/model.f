ok_model.cpp
ok_model_library.cpp
ok_model_regs.cpp
ok_model_frontend.cpp
ok_model_detect.cpp
ok_model_cfo_coarse.cpp
ok_model_framer.cpp
ok_model_derotator.cpp
ok_model_timing.cpp
ok_model_fft.cpp
ok_model_chest.cpp
ok_model_pilot.cpp
ok_model_eq.cpp
ok_model_demap.cpp
ok_model_packer.cpp
