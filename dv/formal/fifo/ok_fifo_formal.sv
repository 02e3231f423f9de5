module ok_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic                       in_ready;
  logic                       out_valid;
  logic [          WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic                       started = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  ok_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  ok_fifo_order #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count),
      .pick     (pick)
  );

endmodule
