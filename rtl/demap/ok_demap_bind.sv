bind ok_demap ok_demap_checker u_ok_demap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(symbols.valid),
    .in_ready(symbols.ready),
    .in_header(symbols.header),
    .in_marker(symbols.marker),
    .in_symbol(symbols.symbol),
    .in_weight(symbols.weight),
    .in_last(symbols.last),
    .out_valid(llrs.valid),
    .out_ready(llrs.ready),
    .out_header(llrs.header),
    .out_marker(llrs.marker),
    .out_constellation(llrs.constellation),
    .out_llr(llrs.llr),
    .out_last(llrs.last)
);
