module ok_pilot_product #(
    parameter int A_W   = 51,
    parameter int B_W   = 27,
    parameter int LOW_W = 14
) (
    input logic clk,
    input logic signed [A_W-1:0] a,
    input logic signed [B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int HIGH_W = B_W - LOW_W;

  logic signed [A_W-1:0] a_held;
  logic signed [B_W-1:0] b_held;
  logic signed [A_W+LOW_W:0] low;
  logic signed [A_W+HIGH_W-1:0] high;

  always_ff @(posedge clk) begin
    a_held <= a;
    b_held <= b;
  end

  // two partial products, the low part of b taken as unsigned
  always_ff @(posedge clk) begin
    low  <= a_held * $signed({1'b0, b_held[LOW_W-1:0]});
    high <= a_held * $signed(b_held[B_W-1:LOW_W]);
  end

  logic signed [A_W+B_W-1:0] sum;

  ok_segmented_adder #(
      .WIDTH(A_W + B_W)
  ) u_sum (
      .a((A_W + B_W)'(low)),
      .b((A_W + B_W)'(high) <<< LOW_W),
      .carry_in(1'b0),
      .sum(sum)
  );

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
