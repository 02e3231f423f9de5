bind ok_ram_sp ok_ram_sp_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .LANES(LANES)
) u_ok_ram_sp_checker (
    .clk    (clk),
    .en     (en),
    .we     (we),
    .lane_we(lane_we),
    .addr   (addr),
    .wdata  (wdata),
    .rdata  (rdata)
);
