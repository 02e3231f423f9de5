module ok_eq_rotate #(
    parameter int W = 16,
    parameter int SHIFT = 14
) (
    input  logic                clk,
    input  logic signed [W-1:0] x_re,
    input  logic signed [W-1:0] x_im,
    input  logic signed [W-1:0] cosine,
    input  logic signed [W-1:0] sine,
    output logic signed [W-1:0] p_re,
    output logic signed [W-1:0] p_im
);

  localparam int DIGITS = W / 2;
  localparam int PRODUCT_W = 2 * W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int ROUND_W = SUM_W + 1;
  localparam int SHIFTED_W = ROUND_W - SHIFT;
  localparam logic signed [ROUND_W-1:0] HALF = ROUND_W'(1) <<< (SHIFT - 1);

  // radix-4 digits of the table values, each -2 .. 2
  logic [DIGITS-1:0] cosine_negative;
  logic [DIGITS-1:0] cosine_one;
  logic [DIGITS-1:0] cosine_two;
  logic [DIGITS-1:0] sine_negative;
  logic [DIGITS-1:0] sine_one;
  logic [DIGITS-1:0] sine_two;

  always_comb begin
    logic [W:0] cosine_bits;
    logic [W:0] sine_bits;
    logic [2:0] triple;
    cosine_bits = {cosine, 1'b0};
    sine_bits   = {sine, 1'b0};
    for (int i = 0; i < DIGITS; i++) begin
      triple = cosine_bits[2*i+:3];
      {cosine_negative[i], cosine_one[i], cosine_two[i]} = ok_pkg::booth_digit(triple);
      triple = sine_bits[2*i+:3];
      {sine_negative[i], sine_one[i], sine_two[i]} = ok_pkg::booth_digit(triple);
    end
  end

  // x times the conjugate of cos + j sin
  logic signed [PRODUCT_W-1:0] products  [4];
  logic signed [PRODUCT_W-1:0] re_cosine;
  logic signed [PRODUCT_W-1:0] im_sine;
  logic signed [PRODUCT_W-1:0] im_cosine;
  logic signed [PRODUCT_W-1:0] re_sine;

  ok_booth_rows #(
      .X_W   (W),
      .DIGITS(DIGITS)
  ) u_re_cosine (
      .x       (x_re),
      .negative(cosine_negative),
      .one     (cosine_one),
      .two     (cosine_two),
      .product (products[0])
  );

  ok_booth_rows #(
      .X_W   (W),
      .DIGITS(DIGITS)
  ) u_im_sine (
      .x       (x_im),
      .negative(sine_negative),
      .one     (sine_one),
      .two     (sine_two),
      .product (products[1])
  );

  ok_booth_rows #(
      .X_W   (W),
      .DIGITS(DIGITS)
  ) u_im_cosine (
      .x       (x_im),
      .negative(cosine_negative),
      .one     (cosine_one),
      .two     (cosine_two),
      .product (products[2])
  );

  ok_booth_rows #(
      .X_W   (W),
      .DIGITS(DIGITS)
  ) u_re_sine (
      .x       (x_re),
      .negative(sine_negative),
      .one     (sine_one),
      .two     (sine_two),
      .product (products[3])
  );

  always_ff @(posedge clk) begin
    re_cosine <= products[0];
    im_sine   <= products[1];
    im_cosine <= products[2];
    re_sine   <= products[3];
  end

  // sums in carry-select segments, because a plain adder of this width does not fit one stage
  logic [SUM_W-1:0] total_re;
  logic [SUM_W-1:0] total_im;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_re (
      .a(SUM_W'(re_cosine)),
      .b(SUM_W'(im_sine)),
      .carry_in(1'b0),
      .sum(total_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_im (
      .a(SUM_W'(im_cosine)),
      .b(~SUM_W'(re_sine)),
      .carry_in(1'b1),
      .sum(total_im)
  );

  always_ff @(posedge clk) begin
    sum_re <= $signed(total_re);
    sum_im <= $signed(total_im);
  end

  if (SHIFTED_W > ok_pkg::SATURATE_W || W > ok_pkg::SATURATE_W) begin : g_width_error
    $error("ok_eq_rotate saturates values and outputs of at most ok_pkg::SATURATE_W bits");
  end

  // round half up and saturate
  always_ff @(posedge clk) begin
    logic signed [ROUND_W-1:0] rounded_re;
    logic signed [ROUND_W-1:0] rounded_im;
    rounded_re = ROUND_W'(sum_re) + HALF;
    rounded_im = ROUND_W'(sum_im) + HALF;
    p_re <= W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(SHIFTED_W'(rounded_re >>> SHIFT)), W));
    p_im <= W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(SHIFTED_W'(rounded_im >>> SHIFT)), W));
  end

endmodule
