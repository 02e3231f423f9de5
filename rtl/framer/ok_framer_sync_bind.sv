bind ok_framer_sync ok_framer_sync_checker u_ok_framer_sync_checker (
    .clk(clk),
    .rst_n(rst_n),
    .result_push(result_push),
    .result_in_ready(result_in_ready)
);
