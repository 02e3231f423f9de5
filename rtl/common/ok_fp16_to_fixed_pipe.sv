module ok_fp16_to_fixed_pipe
  import ok_fp16_pkg::*;
#(
    parameter int OUT_W = 16,
    parameter int FRAC  = 8
) (
    input  logic                    clk,
    input  logic                    en,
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
  localparam logic [4:0] EXP_MAX = 5'd31;

  typedef enum logic [1:0] {
    FINITE,
    NOT_A_NUMBER,
    INFINITE
  } kind_e;

  // place the significand
  kind_e                  kind;
  logic  [     SIG_W-1:0] significand;
  logic  [           4:0] shift;

  kind_e                  place_kind;
  logic                   place_sign;
  logic  [    WIDE_W-1:0] place_wide;

  // round at the binary point
  logic  [QUOTIENT_W-1:0] truncated;
  logic                   increment;
  logic  [QUOTIENT_W-1:0] carries;
  logic  [QUOTIENT_W-1:0] rounded;

  kind_e                  round_kind;
  logic                   round_sign;
  logic  [   CLAMP_W-1:0] round_value;

  // saturate and restore the sign
  logic                   beyond;
  logic  [   CLAMP_W-1:0] magnitude;
  logic  [     OUT_W-1:0] borrows;
  logic  [     OUT_W-1:0] signed_value;

  // stage 1: decode and place
  assign significand = {a[14:10] != '0, a[9:0]};
  assign shift = a[14:10] == '0 ? 5'd0 : a[14:10] - 5'd1;

  always_comb begin
    if (a[14:10] == EXP_MAX && a[9:0] != '0) begin
      kind = NOT_A_NUMBER;
    end else if (a[14:10] == EXP_MAX) begin
      kind = INFINITE;
    end else begin
      kind = FINITE;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      place_kind <= kind;
      place_sign <= a[15];
      place_wide <= WIDE_W'(PLACED_W'(significand) << shift) << LEFT;
    end
  end

  // stage 2: round half to even at the binary point
  assign truncated = QUOTIENT_W'(place_wide >> RIGHT);

  if (RIGHT > 1) begin : g_round
    assign increment = place_wide[RIGHT-1] && (|place_wide[RIGHT-2:0] || truncated[0]);
  end else if (RIGHT == 1) begin : g_round_half
    assign increment = place_wide[0] && truncated[0];
  end else begin : g_exact
    assign increment = 1'b0;
  end

  // an increment flips each bit that has only ones below it
  assign carries = QUOTIENT_W'(below_all(PREFIX_W'(truncated)));
  assign rounded = truncated ^ ({QUOTIENT_W{increment}} & carries);

  always_ff @(posedge clk) begin
    if (en) begin
      round_kind  <= place_kind;
      round_sign  <= place_sign;
      round_value <= CLAMP_W'(rounded);
    end
  end

  // stage 3: saturate in sign and magnitude, then negate. The limit is 2^(OUT_W-1) for a
  // negative result and one less for a positive one.
  assign beyond = |(round_value >> OUT_W)
      || (round_value[OUT_W-1] && (!round_sign || |round_value[OUT_W-2:0]));

  always_comb begin
    if (round_kind == INFINITE || beyond) begin
      magnitude = round_sign ? CLAMP_W'(1) << (OUT_W - 1) : (CLAMP_W'(1) << (OUT_W - 1)) - 1'b1;
    end else begin
      magnitude = round_value;
    end
  end

  // negation keeps each bit that has only zeros below it and inverts the others
  assign borrows = OUT_W'(below_any(PREFIX_W'(magnitude)));
  assign signed_value = OUT_W'(magnitude) ^ ({OUT_W{round_sign}} & borrows);

  always_ff @(posedge clk) begin
    if (en) begin
      y <= round_kind == NOT_A_NUMBER ? '0 : signed_value;
    end
  end

endmodule
