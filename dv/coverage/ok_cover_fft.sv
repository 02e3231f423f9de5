module ok_cover_fft (
    input logic clk,
    input logic rst_n,
    input logic clear
);

  size_change_drained :
  cover property (@(posedge clk) disable iff (!rst_n) clear);

endmodule
