module ok_fp16_from_fixed_pipe
  import ok_fp16_pkg::*;
#(
    parameter int IN_W = 16
) (
    input  logic                   clk,
    input  logic                   en,
    input  logic signed [IN_W-1:0] value,
    input  logic signed [     7:0] exponent,
    output logic        [    15:0] y
);

  localparam int PAD_W = 12;
  localparam int ROUND_W = IN_W + PAD_W;
  localparam int STAGES = $clog2(IN_W);
  localparam int FIRST_STAGES = STAGES / 2;
  localparam int COUNT_W = STAGES + 1;
  localparam int EXPONENT_W = $clog2(IN_W + 16) + 10;
  localparam int LOST_W = ROUND_W + 1;

  // magnitude and exponent range
  logic        [          IN_W-1:0] borrows;
  logic        [          IN_W-1:0] magnitude_in;
  logic signed [    EXPONENT_W-1:0] top_exponent;
  logic                             underflow;
  logic signed [    EXPONENT_W-1:0] distance;

  logic                             unpack_sign;
  logic                             unpack_zero;
  logic        [          IN_W-1:0] unpack_magnitude;
  logic signed [    EXPONENT_W-1:0] unpack_top_exponent;
  logic                             unpack_underflow;
  logic        [       COUNT_W-1:0] unpack_budget;
  logic signed [    EXPONENT_W-1:0] unpack_right_shift;

  // normalization, or the shift into the subnormal range
  logic        [ROUND_W+LOST_W-1:0] spread;

  logic                             shift_sign;
  logic                             shift_zero;
  logic signed [    EXPONENT_W-1:0] shift_top_exponent;
  logic                             shift_underflow;
  logic        [       COUNT_W-1:0] shift_budget;
  logic        [  COUNT_W+IN_W-1:0] shift_partial;
  logic        [       ROUND_W-1:0] shift_subnormal;
  logic                             shift_lost;

  logic                             normal_sign;
  logic                             normal_zero;
  logic signed [    EXPONENT_W-1:0] normal_top_exponent;
  logic                             normal_underflow;
  logic        [  COUNT_W+IN_W-1:0] normal_normalized;
  logic        [       ROUND_W-1:0] normal_subnormal;
  logic                             normal_lost;

  // rounding
  logic        [       ROUND_W-1:0] significand;
  logic signed [    EXPONENT_W-1:0] biased;

  // shift left by the leading zero count, but by no more than budget, in power-of-two
  // steps from 2^first down to 2^last. The count so far enters with the word.
  function automatic logic [COUNT_W+IN_W-1:0] normalize(
      logic [COUNT_W+IN_W-1:0] partial, logic [COUNT_W-1:0] budget_in, int first, int last);
    logic [COUNT_W-1:0] count;
    logic [IN_W-1:0] word;
    {count, word} = partial;
    for (int stage = first; stage >= last; stage--) begin
      if ((word >> (IN_W - (1 << stage))) == '0
          && (count | COUNT_W'(1 << stage)) <= budget_in) begin
        word  = word << (1 << stage);
        count = count | COUNT_W'(1 << stage);
      end
    end
    return {count, word};
  endfunction

  // stage 1: sign and magnitude, where the most negative value fits as unsigned. Negation
  // keeps each bit that has only zeros below it and inverts the others.
  assign borrows = IN_W'(below_any(PREFIX_W'(value)));
  assign magnitude_in = value ^ ({IN_W{value[IN_W-1]}} & borrows);

  // the top input bit sits at biased exponent top_exponent. Normalizing may lower that to 1 at
  // most. Below 1 the word is shifted right instead, by an amount known from the exponent alone.
  assign top_exponent = EXPONENT_W'(IN_W + 14) + EXPONENT_W'(exponent);
  assign underflow = top_exponent < EXPONENT_W'(1);
  assign distance = EXPONENT_W'(1) - top_exponent;

  always_ff @(posedge clk) begin
    if (en) begin
      unpack_sign <= value[IN_W-1];
      unpack_zero <= value == '0;
      unpack_magnitude <= magnitude_in;
      unpack_top_exponent <= top_exponent;
      unpack_underflow <= underflow;
      unpack_budget <= top_exponent > EXPONENT_W'(IN_W) ? COUNT_W'(IN_W)
          : (underflow ? '0 : COUNT_W'(top_exponent - EXPONENT_W'(1)));
      // a shift past the whole word leaves only the sticky bit, like any longer one
      unpack_right_shift <= distance > EXPONENT_W'(LOST_W) ? EXPONENT_W'(LOST_W) : distance;
    end
  end

  // stage 2: the larger normalization steps, and the subnormal shift
  assign spread = {unpack_magnitude, PAD_W'(0), LOST_W'(0)} >> unpack_right_shift;

  always_ff @(posedge clk) begin
    if (en) begin
      shift_sign <= unpack_sign;
      shift_zero <= unpack_zero;
      shift_top_exponent <= unpack_top_exponent;
      shift_underflow <= unpack_underflow;
      shift_budget <= unpack_budget;
      shift_partial <= normalize(
          {COUNT_W'(0), unpack_magnitude}, unpack_budget, STAGES - 1, STAGES - FIRST_STAGES
      );
      shift_subnormal <= spread[ROUND_W+LOST_W-1:LOST_W];
      shift_lost <= |spread[LOST_W-1:0];
    end
  end

  // stage 3: the smaller normalization steps
  always_ff @(posedge clk) begin
    if (en) begin
      normal_sign <= shift_sign;
      normal_zero <= shift_zero;
      normal_top_exponent <= shift_top_exponent;
      normal_underflow <= shift_underflow;
      normal_normalized <= normalize(shift_partial, shift_budget, STAGES - FIRST_STAGES - 1, 0);
      normal_subnormal <= shift_subnormal;
      normal_lost <= shift_lost;
    end
  end

  // stages 4 and 5: exponent, rounding and packing
  assign significand = normal_underflow ? normal_subnormal
      : {normal_normalized[IN_W-1:0], PAD_W'(0)};
  assign biased = normal_underflow ? EXPONENT_W'(1)
      : normal_top_exponent - EXPONENT_W'(normal_normalized[COUNT_W+IN_W-1:IN_W]);

  ok_fp16_round_pipe #(
      .WINDOW_W  (ROUND_W),
      .EXPONENT_W(EXPONENT_W)
  ) u_round (
      .clk     (clk),
      .en      (en),
      .kind    (normal_zero ? FP16_ZERO : FP16_FINITE),
      .sign    (normal_sign),
      .exponent(biased),
      .window  (significand),
      .sticky  (normal_underflow && normal_lost),
      .y       (y)
  );

endmodule
