bind ok_ram_sp ok_ram_sp_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ok_ram_sp_checker (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
