module ok_fp16_from_fixed #(
    parameter int IN_W = 16
) (
    input  logic signed [IN_W-1:0] value,
    input  logic signed [     7:0] exponent,
    output logic        [    15:0] y
);

  localparam int FRAC_W = 10;
  localparam int SIG_W = FRAC_W + 1;
  localparam int PAD_W = 12;
  localparam int ROUND_W = IN_W + PAD_W;
  localparam int STAGES = $clog2(IN_W);
  localparam int COUNT_W = STAGES + 1;
  localparam int EXPONENT_W = $clog2(IN_W + 16) + 10;
  localparam int LOST_W = ROUND_W + 1;
  localparam logic [14:0] INFINITY = 15'h7c00;

  logic                             sign;
  logic        [          IN_W-1:0] magnitude_in;
  logic signed [    EXPONENT_W-1:0] top_exponent;
  logic                             underflow;
  logic        [       COUNT_W-1:0] budget;
  logic        [       COUNT_W-1:0] shift;
  logic        [          IN_W-1:0] shifted;
  logic        [  COUNT_W+IN_W-1:0] normalized;
  logic signed [    EXPONENT_W-1:0] right_shift;
  logic        [ROUND_W+LOST_W-1:0] spread;
  logic        [       ROUND_W-1:0] significand;
  logic                             lost;
  logic signed [    EXPONENT_W-1:0] biased;
  logic        [         SIG_W-1:0] kept;
  logic                             guard;
  logic                             sticky;
  logic        [              14:0] magnitude;

  // shift left by the leading zero count, but by no more than budget, in
  // power-of-two stages. Returns the shift and the shifted value.
  function automatic logic [COUNT_W+IN_W-1:0] normalize(logic [IN_W-1:0] word,
                                                        logic [COUNT_W-1:0] budget_in);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      // count holds only higher powers of two, so OR is the sum
      if ((word >> (IN_W - (1 << stage))) == '0
          && (count | COUNT_W'(1 << stage)) <= budget_in) begin
        word  = word << (1 << stage);
        count = count | COUNT_W'(1 << stage);
      end
    end
    return {count, word};
  endfunction

  // sign and magnitude, where the most negative value fits as unsigned
  assign sign = value[IN_W-1];
  assign magnitude_in = sign ? IN_W'(-value) : IN_W'(value);

  // the top input bit sits at biased exponent top_exponent. Normalizing may
  // lower that to 1 at most. Below 1 the word is shifted right instead, by an
  // amount known from the exponent alone.
  assign top_exponent = EXPONENT_W'(IN_W + 14) + EXPONENT_W'(exponent);
  assign underflow = top_exponent < EXPONENT_W'(1);
  assign budget = top_exponent > EXPONENT_W'(IN_W) ? COUNT_W'(IN_W)
      : (underflow ? '0 : COUNT_W'(top_exponent - EXPONENT_W'(1)));
  assign normalized = normalize(magnitude_in, budget);
  assign shift = normalized[COUNT_W+IN_W-1:IN_W];
  assign shifted = normalized[IN_W-1:0];

  // a shift past the whole word leaves only the sticky bit, like any longer one
  assign right_shift = EXPONENT_W'(1) - top_exponent > EXPONENT_W'(LOST_W) ? EXPONENT_W'(LOST_W)
      : EXPONENT_W'(1) - top_exponent;
  assign spread = {magnitude_in, PAD_W'(0), LOST_W'(0)} >> right_shift;
  assign lost = |spread[LOST_W-1:0];

  assign significand = underflow ? spread[ROUND_W+LOST_W-1:LOST_W] : {shifted, PAD_W'(0)};
  assign biased = underflow ? EXPONENT_W'(1) : top_exponent - EXPONENT_W'(shift);

  // round to nearest even. A clear hidden bit in kept marks a subnormal, whose
  // exponent is then always 1, and a carry out of the fraction moves into the
  // exponent field.
  assign kept = significand[ROUND_W-1-:SIG_W];
  assign guard = significand[ROUND_W-1-SIG_W];
  assign sticky = |significand[ROUND_W-2-SIG_W:0] || (underflow && lost);
  assign magnitude = biased > EXPONENT_W'(30) ? INFINITY
      : {kept[FRAC_W] ? biased[4:0] : 5'd0, kept[FRAC_W-1:0]} + 15'(guard && (sticky || kept[0]));

  assign y = magnitude_in == '0 ? 16'h0000 : {sign, magnitude};

endmodule
