module ok_eq_numerator #(
    parameter  int Y_W     = 18,
    parameter  int DIGITS  = 6,
    parameter  int SHIFT_W = 3,
    parameter  int OUT_W   = 35,
    localparam int H_W     = 2 * DIGITS
) (
    input  logic                      clk,
    input  logic signed [    Y_W-1:0] y_re,
    input  logic signed [    Y_W-1:0] y_im,
    // each part of h is the sum of d_i 4^i times 2^shift, with the digits d_i of ok_booth_rows
    input  logic        [ DIGITS-1:0] re_negative,
    input  logic        [ DIGITS-1:0] re_one,
    input  logic        [ DIGITS-1:0] re_two,
    input  logic        [ DIGITS-1:0] im_negative,
    input  logic        [ DIGITS-1:0] im_one,
    input  logic        [ DIGITS-1:0] im_two,
    input  logic        [SHIFT_W-1:0] shift_re,
    input  logic        [SHIFT_W-1:0] shift_im,
    output logic signed [  OUT_W-1:0] p_re,
    output logic signed [  OUT_W-1:0] p_im
);

  localparam int PRODUCT_W = Y_W + H_W;

  // partial products of y conj(h)
  logic signed [PRODUCT_W-1:0] products[4];
  logic signed [PRODUCT_W-1:0] re_re;
  logic signed [PRODUCT_W-1:0] im_im;
  logic signed [PRODUCT_W-1:0] im_re;
  logic signed [PRODUCT_W-1:0] re_im;
  logic [SHIFT_W-1:0] shift_re1;
  logic [SHIFT_W-1:0] shift_im1;

  ok_booth_rows #(
      .X_W   (Y_W),
      .DIGITS(DIGITS)
  ) u_re_re (
      .x       (y_re),
      .negative(re_negative),
      .one     (re_one),
      .two     (re_two),
      .product (products[0])
  );

  ok_booth_rows #(
      .X_W   (Y_W),
      .DIGITS(DIGITS)
  ) u_im_im (
      .x       (y_im),
      .negative(im_negative),
      .one     (im_one),
      .two     (im_two),
      .product (products[1])
  );

  ok_booth_rows #(
      .X_W   (Y_W),
      .DIGITS(DIGITS)
  ) u_im_re (
      .x       (y_im),
      .negative(re_negative),
      .one     (re_one),
      .two     (re_two),
      .product (products[2])
  );

  ok_booth_rows #(
      .X_W   (Y_W),
      .DIGITS(DIGITS)
  ) u_re_im (
      .x       (y_re),
      .negative(im_negative),
      .one     (im_one),
      .two     (im_two),
      .product (products[3])
  );

  always_ff @(posedge clk) begin
    re_re <= products[0];
    im_im <= products[1];
    im_re <= products[2];
    re_im <= products[3];
    shift_re1 <= shift_re;
    shift_im1 <= shift_im;
  end

  // scale by the part exponents
  logic signed [OUT_W-1:0] re_re2;
  logic signed [OUT_W-1:0] im_im2;
  logic signed [OUT_W-1:0] im_re2;
  logic signed [OUT_W-1:0] re_im2;

  always_ff @(posedge clk) begin
    re_re2 <= OUT_W'(re_re) <<< shift_re1;
    im_re2 <= OUT_W'(im_re) <<< shift_re1;
    im_im2 <= OUT_W'(im_im) <<< shift_im1;
    re_im2 <= OUT_W'(re_im) <<< shift_im1;
  end

  // sum and difference
  logic [OUT_W-1:0] total_re;
  logic [OUT_W-1:0] total_im;

  ok_segmented_adder #(
      .WIDTH(OUT_W)
  ) u_sum_re (
      .a(re_re2),
      .b(im_im2),
      .carry_in(1'b0),
      .sum(total_re)
  );

  ok_segmented_adder #(
      .WIDTH(OUT_W)
  ) u_sum_im (
      .a(im_re2),
      .b(~re_im2),
      .carry_in(1'b1),
      .sum(total_im)
  );

  always_ff @(posedge clk) begin
    p_re <= $signed(total_re);
    p_im <= $signed(total_im);
  end

endmodule
