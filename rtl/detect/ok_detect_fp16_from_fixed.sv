module ok_detect_fp16_from_fixed #(
    parameter int IN_W = 16
) (
    input  logic                   clk,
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
  logic signed [    EXPONENT_W-1:0] right_shift;


  logic                             sign_q;
  logic                             zero_q;
  logic signed [    EXPONENT_W-1:0] top_exponent_q;
  logic                             underflow_q;
  logic        [       COUNT_W-1:0] budget_q;
  logic        [          IN_W-1:0] magnitude_q;
  logic signed [    EXPONENT_W-1:0] right_shift_q;

  logic        [       COUNT_W-1:0] shift;
  logic        [          IN_W-1:0] shifted;
  logic        [  COUNT_W+IN_W-1:0] normalized;

  logic        [ROUND_W+LOST_W-1:0] spread;
  logic        [       ROUND_W-1:0] significand;
  logic                             lost;
  logic signed [    EXPONENT_W-1:0] biased;
  logic                             guard;
  logic                             sticky;

  logic                             sign_round;
  logic                             zero_round;
  logic signed [    EXPONENT_W-1:0] biased_round;
  logic        [         SIG_W-1:0] kept_round;
  logic                             increment_round;
  logic        [              14:0] magnitude;

  function automatic logic [COUNT_W+IN_W-1:0] normalize(logic [IN_W-1:0] word,
                                                        logic [COUNT_W-1:0] budget_in);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if ((word >> (IN_W - (1 << stage))) == '0
          && (count | COUNT_W'(1 << stage)) <= budget_in) begin
        word  = word << (1 << stage);
        count = count | COUNT_W'(1 << stage);
      end
    end
    return {count, word};
  endfunction

  // magnitude and exponent
  assign sign = value[IN_W-1];
  assign magnitude_in = sign ? IN_W'(-value) : IN_W'(value);
  assign top_exponent = EXPONENT_W'(IN_W + 14) + EXPONENT_W'(exponent);
  assign underflow = top_exponent < EXPONENT_W'(1);
  assign budget = top_exponent > EXPONENT_W'(IN_W) ? COUNT_W'(IN_W)
      : (underflow ? '0 : COUNT_W'(top_exponent - EXPONENT_W'(1)));

  assign right_shift = EXPONENT_W'(1) - top_exponent > EXPONENT_W'(LOST_W) ? EXPONENT_W'(LOST_W)
      : EXPONENT_W'(1) - top_exponent;

  always_ff @(posedge clk) begin
    sign_q <= sign;
    zero_q <= magnitude_in == '0;
    top_exponent_q <= top_exponent;
    underflow_q <= underflow;
    budget_q <= budget;
    magnitude_q <= magnitude_in;
    right_shift_q <= right_shift;
  end

  // leading-zero shift, or the subnormal shift
  assign normalized = normalize(magnitude_q, budget_q);
  assign shift = normalized[COUNT_W+IN_W-1:IN_W];
  assign shifted = normalized[IN_W-1:0];
  assign spread = {magnitude_q, PAD_W'(0), LOST_W'(0)} >> right_shift_q;
  assign lost = |spread[LOST_W-1:0];
  assign significand = underflow_q ? spread[ROUND_W+LOST_W-1:LOST_W] : {shifted, PAD_W'(0)};
  assign biased = underflow_q ? EXPONENT_W'(1) : top_exponent_q - EXPONENT_W'(shift);

  // round to nearest even
  assign guard = significand[ROUND_W-1-SIG_W];
  assign sticky = |significand[ROUND_W-2-SIG_W:0] || (underflow_q && lost);

  always_ff @(posedge clk) begin
    sign_round <= sign_q;
    zero_round <= zero_q;
    biased_round <= biased;
    kept_round <= significand[ROUND_W-1-:SIG_W];
    increment_round <= guard && (sticky || significand[ROUND_W-SIG_W]);
  end

  assign magnitude = biased_round > EXPONENT_W'(30) ? INFINITY
      : {kept_round[FRAC_W] ? biased_round[4:0] : 5'd0, kept_round[FRAC_W-1:0]}
      + 15'(increment_round);

  assign y = zero_round ? 16'h0000 : {sign_round, magnitude};

endmodule
