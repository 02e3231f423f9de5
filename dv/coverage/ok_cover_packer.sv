module ok_cover_packer (
    input logic clk,
    input logic rst_n,
    input logic datapath_rst_n,
    input logic symbol_open,
    input logic close_out
);

  soft_reset_mid_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) !datapath_rst_n && symbol_open);

  close_out_sent :
  cover property (@(posedge clk) disable iff (!rst_n) close_out);

endmodule
