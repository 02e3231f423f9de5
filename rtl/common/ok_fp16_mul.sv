module ok_fp16_mul (
    input  logic [15:0] a,
    input  logic [15:0] b,
    output logic [15:0] y
);

  localparam int FRAC_W = 10;
  localparam int SIG_W = FRAC_W + 1;
  localparam int PRODUCT_W = 2 * SIG_W;
  localparam int LOST_W = 32;
  localparam int SCALE_W = 6;
  localparam int STAGES = 5;
  localparam logic [4:0] EXP_MAX = 5'd31;
  localparam logic [14:0] INFINITY = 15'h7c00;
  localparam logic [15:0] QUIET_NAN = 16'h7e00;

  logic                         a_zero;
  logic                         b_zero;
  logic                         a_infinite;
  logic                         b_infinite;
  logic                         a_nan;
  logic                         b_nan;
  logic [            SIG_W-1:0] a_sig;
  logic [            SIG_W-1:0] b_sig;
  logic [                  4:0] a_scale;
  logic [                  4:0] b_scale;
  logic                         sign;
  logic [          SCALE_W-1:0] scale_sum;
  logic                         underflow;
  logic [          SCALE_W-1:0] budget;
  logic [          SCALE_W-1:0] right_shift;
  logic [        PRODUCT_W-1:0] product;
  logic [SCALE_W+PRODUCT_W-1:0] normalized;
  logic [ PRODUCT_W+LOST_W-1:0] spread;
  logic [        PRODUCT_W-1:0] significand;
  logic                         lost;
  logic [          SCALE_W-1:0] exponent;
  logic [            SIG_W-1:0] kept;
  logic                         guard;
  logic                         sticky;
  logic [                 14:0] magnitude;

  // shift left by the leading zero count, but by no more than budget, in
  // power-of-two stages. Returns the shift and the shifted value.
  function automatic logic [SCALE_W+PRODUCT_W-1:0] normalize(logic [PRODUCT_W-1:0] value,
                                                             logic [SCALE_W-1:0] budget_in);
    logic [SCALE_W-1:0] count;
    count = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      // count holds only higher powers of two, so OR is the sum
      if ((value >> (PRODUCT_W - (1 << stage))) == '0
          && (count | SCALE_W'(1 << stage)) <= budget_in) begin
        value = value << (1 << stage);
        count = count | SCALE_W'(1 << stage);
      end
    end
    return {count, value};
  endfunction

  // unpack
  assign a_zero = a[14:10] == '0 && a[9:0] == '0;
  assign b_zero = b[14:10] == '0 && b[9:0] == '0;
  assign a_infinite = a[14:10] == EXP_MAX && a[9:0] == '0;
  assign b_infinite = b[14:10] == EXP_MAX && b[9:0] == '0;
  assign a_nan = a[14:10] == EXP_MAX && a[9:0] != '0;
  assign b_nan = b[14:10] == EXP_MAX && b[9:0] != '0;
  assign a_sig = {a[14:10] != '0, a[9:0]};
  assign b_sig = {b[14:10] != '0, b[9:0]};
  assign a_scale = a[14:10] == '0 ? 5'd1 : a[14:10];
  assign b_scale = b[14:10] == '0 ? 5'd1 : b[14:10];
  assign sign = a[15] ^ b[15];

  // the top product bit sits at biased exponent scale_sum - 14. At or above 15
  // the product is normalized within that range, below it is shifted right
  // into the subnormal range by an amount known from the exponents alone.
  assign scale_sum = SCALE_W'(a_scale) + SCALE_W'(b_scale);
  assign underflow = scale_sum < SCALE_W'(15);
  assign budget = underflow ? '0 : scale_sum - SCALE_W'(15);
  assign right_shift = underflow ? SCALE_W'(15) - scale_sum : '0;

  assign product = a_sig * b_sig;
  assign normalized = normalize(product, budget);
  assign spread = {product, LOST_W'(0)} >> right_shift;
  assign lost = |spread[LOST_W-1:0];
  assign significand = underflow ? spread[PRODUCT_W+LOST_W-1:LOST_W] : normalized[PRODUCT_W-1:0];
  assign exponent = underflow ? SCALE_W'(1)
      : scale_sum - SCALE_W'(14) - normalized[SCALE_W+PRODUCT_W-1:PRODUCT_W];

  // round to nearest even. A clear hidden bit in kept marks a subnormal, whose
  // exponent is then always 1, and a carry out of the fraction moves into the
  // exponent field.
  assign kept = significand[PRODUCT_W-1-:SIG_W];
  assign guard = significand[PRODUCT_W-1-SIG_W];
  assign sticky = |significand[PRODUCT_W-2-SIG_W:0] || (underflow && lost);
  assign magnitude = exponent > SCALE_W'(30) ? INFINITY
      : {kept[FRAC_W] ? exponent[4:0] : 5'd0, kept[FRAC_W-1:0]} + 15'(guard && (sticky || kept[0]));

  always_comb begin
    if (a_nan || b_nan || (a_infinite && b_zero) || (a_zero && b_infinite)) begin
      y = QUIET_NAN;
    end else if (a_infinite || b_infinite) begin
      y = {sign, INFINITY};
    end else if (a_zero || b_zero) begin
      y = {sign, 15'd0};
    end else begin
      y = {sign, magnitude};
    end
  end

endmodule
