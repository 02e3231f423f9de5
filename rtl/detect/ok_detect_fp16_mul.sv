module ok_detect_fp16_mul (
    input  logic        clk,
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

  typedef enum logic [1:0] {
    FINITE,
    NOT_A_NUMBER,
    INFINITE,
    ZERO
  } kind_e;

  logic                          a_zero;
  logic                          b_zero;
  logic                          a_infinite;
  logic                          b_infinite;
  logic                          a_nan;
  logic                          b_nan;
  logic  [            SIG_W-1:0] a_sig;
  logic  [            SIG_W-1:0] b_sig;
  logic  [                  4:0] a_scale;
  logic  [                  4:0] b_scale;
  kind_e                         kind;
  logic  [          SCALE_W-1:0] scale_sum;

  kind_e                         kind_q;
  logic                          sign_q;
  logic  [          SCALE_W-1:0] scale_sum_q;
  logic  [        PRODUCT_W-1:0] product_q;

  logic                          underflow;
  logic  [          SCALE_W-1:0] budget;
  logic  [          SCALE_W-1:0] right_shift;
  logic  [SCALE_W+PRODUCT_W-1:0] normalized;
  logic  [ PRODUCT_W+LOST_W-1:0] spread;
  logic  [        PRODUCT_W-1:0] significand;
  logic                          lost;
  logic  [          SCALE_W-1:0] exponent;
  logic                          guard;
  logic                          sticky;

  kind_e                         kind_round;
  logic                          sign_round;
  logic  [          SCALE_W-1:0] exponent_round;
  logic  [            SIG_W-1:0] kept_round;
  logic                          increment_round;
  logic  [                 14:0] magnitude;

  function automatic logic [SCALE_W+PRODUCT_W-1:0] normalize(logic [PRODUCT_W-1:0] value,
                                                             logic [SCALE_W-1:0] budget_in);
    logic [SCALE_W-1:0] count;
    count = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if ((value >> (PRODUCT_W - (1 << stage))) == '0
          && (count | SCALE_W'(1 << stage)) <= budget_in) begin
        value = value << (1 << stage);
        count = count | SCALE_W'(1 << stage);
      end
    end
    return {count, value};
  endfunction

  // unpack and multiply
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
  assign scale_sum = SCALE_W'(a_scale) + SCALE_W'(b_scale);

  always_comb begin
    if (a_nan || b_nan || (a_infinite && b_zero) || (a_zero && b_infinite)) begin
      kind = NOT_A_NUMBER;
    end else if (a_infinite || b_infinite) begin
      kind = INFINITE;
    end else if (a_zero || b_zero) begin
      kind = ZERO;
    end else begin
      kind = FINITE;
    end
  end

  always_ff @(posedge clk) begin
    kind_q <= kind;
    sign_q <= a[15] ^ b[15];
    scale_sum_q <= scale_sum;
    product_q <= a_sig * b_sig;
  end

  // normalize or shift into the subnormal range
  assign underflow = scale_sum_q < SCALE_W'(15);
  assign budget = underflow ? '0 : scale_sum_q - SCALE_W'(15);
  assign right_shift = underflow ? SCALE_W'(15) - scale_sum_q : '0;
  assign normalized = normalize(product_q, budget);
  assign spread = {product_q, LOST_W'(0)} >> right_shift;
  assign lost = |spread[LOST_W-1:0];
  assign significand = underflow ? spread[PRODUCT_W+LOST_W-1:LOST_W] : normalized[PRODUCT_W-1:0];
  assign exponent = underflow ? SCALE_W'(1)
      : scale_sum_q - SCALE_W'(14) - normalized[SCALE_W+PRODUCT_W-1:PRODUCT_W];

  // round to nearest even
  assign guard = significand[PRODUCT_W-1-SIG_W];
  assign sticky = |significand[PRODUCT_W-2-SIG_W:0] || (underflow && lost);

  always_ff @(posedge clk) begin
    kind_round <= kind_q;
    sign_round <= sign_q;
    exponent_round <= exponent;
    kept_round <= significand[PRODUCT_W-1-:SIG_W];
    increment_round <= guard && (sticky || significand[PRODUCT_W-SIG_W]);
  end

  assign magnitude = exponent_round > SCALE_W'(30) ? INFINITY
      : {kept_round[FRAC_W] ? exponent_round[4:0] : 5'd0, kept_round[FRAC_W-1:0]}
      + 15'(increment_round);

  always_comb begin
    unique case (kind_round)
      NOT_A_NUMBER: y = QUIET_NAN;
      INFINITE: y = {sign_round, INFINITY};
      ZERO: y = {sign_round, 15'd0};
      default: y = {sign_round, magnitude};
    endcase
  end

endmodule
