module ok_fp16_to_fixed #(
    parameter int OUT_W = 16,
    parameter int FRAC  = 8
) (
    input  logic        [     15:0] a,
    output logic signed [OUT_W-1:0] y
);

  localparam int FRAC_W = 10;
  localparam int SIG_W = FRAC_W + 1;
  // a significand placed at bit (scale - 1) is a * 2^24
  localparam int PLACED_W = SIG_W + 29;
  localparam int POINT = 24 - FRAC;
  localparam int LEFT = POINT < 0 ? -POINT : 0;
  localparam int RIGHT = POINT > 0 ? POINT : 0;
  localparam int WIDE_W = (PLACED_W > RIGHT + 2 ? PLACED_W : RIGHT + 2) + LEFT;
  localparam int QUOTIENT_W = WIDE_W - RIGHT + 1;
  localparam int CLAMP_W = (QUOTIENT_W > OUT_W ? QUOTIENT_W : OUT_W) + 1;
  localparam logic [CLAMP_W-1:0] POSITIVE_MAX = CLAMP_W'({1'b0, {(OUT_W - 1) {1'b1}}});
  localparam logic [CLAMP_W-1:0] NEGATIVE_MAX = POSITIVE_MAX + 1'b1;
  localparam logic [4:0] EXP_MAX = 5'd31;

  logic                  sign;
  logic                  infinite;
  logic                  nan;
  logic [     SIG_W-1:0] significand;
  logic [           4:0] shift;
  logic [  PLACED_W-1:0] placed;
  logic [    WIDE_W-1:0] wide;
  logic [QUOTIENT_W-1:0] rounded;
  logic [   CLAMP_W-1:0] magnitude;
  logic [   CLAMP_W-1:0] limit;

  assign sign = a[15];
  assign infinite = a[14:10] == EXP_MAX && a[9:0] == '0;
  assign nan = a[14:10] == EXP_MAX && a[9:0] != '0;
  assign significand = {a[14:10] != '0, a[9:0]};
  assign shift = a[14:10] == '0 ? 5'd0 : a[14:10] - 5'd1;

  assign placed = PLACED_W'(significand) << shift;
  assign wide = WIDE_W'(placed) << LEFT;

  // round half to even at the binary point
  if (RIGHT > 1) begin : g_round
    logic guard;
    logic sticky;
    logic [QUOTIENT_W-1:0] truncated;
    assign truncated = QUOTIENT_W'(wide >> RIGHT);
    assign guard = wide[RIGHT-1];
    assign sticky = |wide[RIGHT-2:0];
    assign rounded = truncated + QUOTIENT_W'(guard && (sticky || truncated[0]));
  end else if (RIGHT == 1) begin : g_round_half
    logic [QUOTIENT_W-1:0] truncated;
    assign truncated = QUOTIENT_W'(wide >> 1);
    assign rounded   = truncated + QUOTIENT_W'(wide[0] && truncated[0]);
  end else begin : g_exact
    assign rounded = QUOTIENT_W'(wide);
  end

  // saturate in sign and magnitude
  assign limit = sign ? NEGATIVE_MAX : POSITIVE_MAX;
  assign magnitude = infinite || CLAMP_W'(rounded) > limit ? limit : CLAMP_W'(rounded);

  always_comb begin
    if (nan) begin
      y = '0;
    end else if (sign) begin
      y = OUT_W'(-magnitude);
    end else begin
      y = OUT_W'(magnitude);
    end
  end

endmodule
