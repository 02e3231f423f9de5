module ok_tb_symbol_tap
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic marker,
    input job_header_t header,
    input eq_t symbol,
    input logic last
);

  import "DPI-C" function void tb_symbol_beat(
    input int burst_id,
    input int symbol_index,
    input int re,
    input int im,
    input int last
  );

  always_ff @(posedge clk) begin
    if (rst_n && valid && ready && !marker) begin
      tb_symbol_beat(int'(header.burst_id), int'(header.symbol), int'(symbol.re), int'(symbol.im),
                     int'(last));
    end
  end

endmodule

bind ok_ofdm_rx ok_tb_symbol_tap u_tb_symbol_tap (
    .clk(clk),
    .rst_n(datapath_rst_n),
    .valid(symbols.valid),
    .ready(symbols.ready),
    .marker(symbols.marker),
    .header(symbols.header),
    .symbol(symbols.symbol),
    .last(symbols.last)
);
