module ok_chest_rotate #(
    parameter int A_W = 26,
    parameter int B_W = 16,
    parameter int OUT_W = 28,
    parameter int SHIFT = 14,
    parameter bit CONJ_B = 1'b0
) (
    input logic clk,

    input logic signed [A_W-1:0] a_re,
    input logic signed [A_W-1:0] a_im,
    input logic signed [  A_W:0] a_sum,
    input logic signed [B_W-1:0] b_re,
    input logic signed [B_W-1:0] b_sum,
    input logic signed [B_W-1:0] b_diff,

    output logic signed [OUT_W-1:0] p_re,
    output logic signed [OUT_W-1:0] p_im
);

  localparam int DIGITS = B_W / 2;
  localparam int COMMON_W = A_W + 1 + B_W;
  localparam int CROSS_W = A_W + B_W + 1;
  localparam int SUM_W = A_W + B_W + 2;
  localparam int ROUND_W = SUM_W + 1;
  localparam int SHIFTED_W = ROUND_W - SHIFT;
  localparam logic signed [ROUND_W-1:0] HALF = SHIFT > 0 ? ROUND_W'(1) <<< (SHIFT - 1) : '0;

  logic signed [ COMMON_W-1:0] common;
  logic signed [  CROSS_W-1:0] cross_re;
  logic signed [  CROSS_W-1:0] cross_im;
  logic        [    SUM_W-1:0] total_re;
  logic        [    SUM_W-1:0] total_im;
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;
  logic signed [  ROUND_W-1:0] rounded_re;
  logic signed [  ROUND_W-1:0] rounded_im;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  if (SHIFTED_W > ok_pkg::SATURATE_W || OUT_W > ok_pkg::SATURATE_W) begin : g_width_error
    $error("ok_chest_rotate saturates values and outputs of at most ok_pkg::SATURATE_W bits");
  end

  // radix-4 digits of c, c + d and c - d, each -2 .. 2
  logic [2:0][DIGITS-1:0] digit_negative;
  logic [2:0][DIGITS-1:0] digit_one;
  logic [2:0][DIGITS-1:0] digit_two;

  always_comb begin
    logic [2:0][B_W:0] bits;
    logic [2:0] triple;
    bits[0] = {b_re, 1'b0};
    bits[1] = {b_sum, 1'b0};
    bits[2] = {b_diff, 1'b0};
    for (int operand = 0; operand < 3; operand++) begin
      for (int d = 0; d < DIGITS; d++) begin
        triple = bits[operand][2*d+:3];
        {digit_negative[operand][d], digit_one[operand][d], digit_two[operand][d]} =
            ok_pkg::booth_digit(triple);
      end
    end
  end

  // three products, with b = c + jd, b_sum = c + d and b_diff = c - d
  localparam int RE_OPERAND = CONJ_B ? 2 : 1;
  localparam int IM_OPERAND = CONJ_B ? 1 : 2;

  logic signed [COMMON_W-1:0] common_product;
  logic signed [ A_W+B_W-1:0] cross_re_product;
  logic signed [ A_W+B_W-1:0] cross_im_product;

  ok_booth_rows #(
      .X_W   (A_W + 1),
      .DIGITS(DIGITS)
  ) u_common (
      .x       (a_sum),
      .negative(digit_negative[0]),
      .one     (digit_one[0]),
      .two     (digit_two[0]),
      .product (common_product)
  );

  ok_booth_rows #(
      .X_W   (A_W),
      .DIGITS(DIGITS)
  ) u_cross_re (
      .x       (a_im),
      .negative(digit_negative[RE_OPERAND]),
      .one     (digit_one[RE_OPERAND]),
      .two     (digit_two[RE_OPERAND]),
      .product (cross_re_product)
  );

  ok_booth_rows #(
      .X_W   (A_W),
      .DIGITS(DIGITS)
  ) u_cross_im (
      .x       (a_re),
      .negative(digit_negative[IM_OPERAND]),
      .one     (digit_one[IM_OPERAND]),
      .two     (digit_two[IM_OPERAND]),
      .product (cross_im_product)
  );

  always_ff @(posedge clk) begin
    common   <= common_product;
    cross_re <= CROSS_W'(cross_re_product);
    cross_im <= CROSS_W'(cross_im_product);
  end

  // both parts are the common product less a cross product
  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_re (
      .a(SUM_W'(common)),
      .b(~SUM_W'(cross_re)),
      .carry_in(1'b1),
      .sum(total_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_im (
      .a(SUM_W'(common)),
      .b(~SUM_W'(cross_im)),
      .carry_in(1'b1),
      .sum(total_im)
  );

  always_ff @(posedge clk) begin
    sum_re <= $signed(total_re);
    sum_im <= $signed(total_im);
  end

  // round half up and saturate
  assign rounded_re = ROUND_W'(sum_re) + HALF;
  assign rounded_im = ROUND_W'(sum_im) + HALF;
  assign shifted_re = SHIFTED_W'(rounded_re >>> SHIFT);
  assign shifted_im = SHIFTED_W'(rounded_im >>> SHIFT);

  always_ff @(posedge clk) begin
    p_re <= OUT_W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(shifted_re), OUT_W));
    p_im <= OUT_W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(shifted_im), OUT_W));
  end

endmodule
