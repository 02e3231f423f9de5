bind ok_ram_2p ok_ram_2p_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ok_ram_2p_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
