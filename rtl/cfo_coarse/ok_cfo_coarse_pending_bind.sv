bind ok_cfo_coarse_pending ok_cfo_coarse_pending_checker #(
    .DEPTH(DEPTH)
) u_ok_cfo_coarse_pending_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .push(push),
    .pop(pop),
    .count(count),
    .write_pointer(write_pointer),
    .read_pointer(read_pointer)
);
