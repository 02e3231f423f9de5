module ok_fft_multiply
  import ok_fft_pkg::*;
#(
    parameter int A_W   = 18,
    parameter int OUT_W = 18,
    parameter int SHIFT = 14
) (
    input  logic                        clk,
    input  logic                        en,
    // a_sum = a_re + a_im, a_diff = a_im - a_re and b_sum = b_re + b_im come in with the parts
    input  logic signed     [  A_W-1:0] a_re,
    input  logic signed     [    A_W:0] a_sum,
    input  logic signed     [    A_W:0] a_diff,
    input  twiddle_digits_t             b_re,
    input  twiddle_digits_t             b_im,
    input  twiddle_digits_t             b_sum,
    output logic signed     [OUT_W-1:0] p_re,
    output logic signed     [OUT_W-1:0] p_im
);

  localparam int X_W = A_W + 1;
  localparam int HALF = TWIDDLE_DIGITS / 2;
  localparam int LOW_W = 2 * HALF;
  localparam int SUM_W = A_W + TWIDDLE_W + 1;

  // three products: re = a_re b_sum - a_sum b_im, im = a_re b_sum + a_diff b_re, each split into
  // the rows of the low and the high twiddle digits, because the whole product misses the clock
  logic signed [A_W+LOW_W-1:0] common_high;
  logic signed [A_W+LOW_W-1:0] common_low;
  logic signed [X_W+LOW_W-1:0] minus_high;
  logic signed [X_W+LOW_W-1:0] minus_low;
  logic signed [X_W+LOW_W-1:0] plus_high;
  logic signed [X_W+LOW_W-1:0] plus_low;
  logic signed [A_W+LOW_W-1:0] common_high0;
  logic signed [A_W+LOW_W-1:0] common_low0;
  logic signed [X_W+LOW_W-1:0] minus_high0;
  logic signed [X_W+LOW_W-1:0] minus_low0;
  logic signed [X_W+LOW_W-1:0] plus_high0;
  logic signed [X_W+LOW_W-1:0] plus_low0;

  ok_booth_rows #(
      .X_W   (A_W),
      .DIGITS(HALF)
  ) u_common_high (
      .x       (a_re),
      .negative(b_sum.negative[TWIDDLE_DIGITS-1:HALF]),
      .one     (b_sum.one[TWIDDLE_DIGITS-1:HALF]),
      .two     (b_sum.two[TWIDDLE_DIGITS-1:HALF]),
      .product (common_high0)
  );

  ok_booth_rows #(
      .X_W   (A_W),
      .DIGITS(HALF)
  ) u_common_low (
      .x       (a_re),
      .negative(b_sum.negative[HALF-1:0]),
      .one     (b_sum.one[HALF-1:0]),
      .two     (b_sum.two[HALF-1:0]),
      .product (common_low0)
  );

  ok_booth_rows #(
      .X_W   (X_W),
      .DIGITS(HALF)
  ) u_minus_high (
      .x       (a_sum),
      .negative(b_im.negative[TWIDDLE_DIGITS-1:HALF]),
      .one     (b_im.one[TWIDDLE_DIGITS-1:HALF]),
      .two     (b_im.two[TWIDDLE_DIGITS-1:HALF]),
      .product (minus_high0)
  );

  ok_booth_rows #(
      .X_W   (X_W),
      .DIGITS(HALF)
  ) u_minus_low (
      .x       (a_sum),
      .negative(b_im.negative[HALF-1:0]),
      .one     (b_im.one[HALF-1:0]),
      .two     (b_im.two[HALF-1:0]),
      .product (minus_low0)
  );

  ok_booth_rows #(
      .X_W   (X_W),
      .DIGITS(HALF)
  ) u_plus_high (
      .x       (a_diff),
      .negative(b_re.negative[TWIDDLE_DIGITS-1:HALF]),
      .one     (b_re.one[TWIDDLE_DIGITS-1:HALF]),
      .two     (b_re.two[TWIDDLE_DIGITS-1:HALF]),
      .product (plus_high0)
  );

  ok_booth_rows #(
      .X_W   (X_W),
      .DIGITS(HALF)
  ) u_plus_low (
      .x       (a_diff),
      .negative(b_re.negative[HALF-1:0]),
      .one     (b_re.one[HALF-1:0]),
      .two     (b_re.two[HALF-1:0]),
      .product (plus_low0)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      common_high <= common_high0;
      common_low  <= common_low0;
      minus_high  <= minus_high0;
      minus_low   <= minus_low0;
      plus_high   <= plus_high0;
      plus_low    <= plus_low0;
    end
  end

  // joins and sums in carry-select segments, because plain adders of these widths miss the clock
  logic [SUM_W-1:0] common_joined;
  logic [SUM_W-1:0] minus_joined;
  logic [SUM_W-1:0] plus_joined;
  logic signed [SUM_W-1:0] full_common;
  logic signed [SUM_W-1:0] full_minus;
  logic signed [SUM_W-1:0] full_plus;
  logic [SUM_W-1:0] total_re;
  logic [SUM_W-1:0] total_im;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_join_common (
      .a(SUM_W'(common_high) <<< LOW_W),
      .b(SUM_W'(common_low)),
      .carry_in(1'b0),
      .sum(common_joined)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_join_minus (
      .a(SUM_W'(minus_high) <<< LOW_W),
      .b(SUM_W'(minus_low)),
      .carry_in(1'b0),
      .sum(minus_joined)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_join_plus (
      .a(SUM_W'(plus_high) <<< LOW_W),
      .b(SUM_W'(plus_low)),
      .carry_in(1'b0),
      .sum(plus_joined)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      full_common <= $signed(common_joined);
      full_minus  <= $signed(minus_joined);
      full_plus   <= $signed(plus_joined);
    end
  end

  // sum and difference
  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_re (
      .a(full_common),
      .b(~full_minus),
      .carry_in(1'b1),
      .sum(total_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_im (
      .a(full_common),
      .b(full_plus),
      .carry_in(1'b0),
      .sum(total_im)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      sum_re <= $signed(total_re);
      sum_im <= $signed(total_im);
    end
  end

  // round half up and saturate
  ok_fft_round #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT)
  ) u_round (
      .clk(clk),
      .en(en),
      .in_re(sum_re),
      .in_im(sum_im),
      .negate_im(1'b0),
      .p_re(p_re),
      .p_im(p_im)
  );

endmodule
