ok_ofdm_rx_checker.sv
ok_ofdm_rx_bind.sv
