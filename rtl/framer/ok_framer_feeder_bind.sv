bind ok_framer_fft_feeder ok_framer_feeder_checker u_ok_framer_feeder_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid && !cmd_marker),
    .cmd_ready(cmd_ready),
    .idle(read_state == R_IDLE)
);

bind ok_framer_corr_feeder ok_framer_feeder_checker u_ok_framer_feeder_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .idle(state == IDLE)
);

bind ok_framer_sync_read ok_framer_feeder_checker u_ok_framer_feeder_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .idle(state == IDLE)
);
