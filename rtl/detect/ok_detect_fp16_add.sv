module ok_detect_fp16_add (
    input  logic        clk,
    input  logic [15:0] a,
    input  logic [15:0] b,
    output logic [15:0] y
);

  localparam int FRAC_W = 10;
  localparam int SIG_W = FRAC_W + 1;
  localparam int GUARD_W = 13;
  localparam int ALIGN_W = SIG_W + GUARD_W;
  localparam int SUM_W = ALIGN_W + 1;
  localparam int NEAR_W = SIG_W + 1;
  localparam int LOST_W = 32;
  localparam int SCALE_W = 5;
  localparam int EXPONENT_W = SCALE_W + 1;
  localparam int STAGES = 4;
  localparam logic [4:0] EXP_MAX = 5'd31;
  localparam logic [14:0] INFINITY = 15'h7c00;
  localparam logic [15:0] QUIET_NAN = 16'h7e00;

  typedef enum logic [1:0] {
    FINITE,
    NOT_A_NUMBER,
    INFINITE,
    ZERO
  } kind_e;

  // classification
  logic                       a_infinite;
  logic                       b_infinite;
  logic                       a_nan;
  logic                       b_nan;
  logic                       subtract;
  logic                       exact_zero;
  kind_e                      kind;
  logic                       special_sign;

  // order by exponent
  logic  [         SIG_W-1:0] a_sig;
  logic  [         SIG_W-1:0] b_sig;
  logic  [       SCALE_W-1:0] a_scale;
  logic  [       SCALE_W-1:0] b_scale;
  logic                       swap;
  logic                       larger_sign;
  logic  [         SIG_W-1:0] larger_sig;
  logic  [         SIG_W-1:0] smaller_sig;
  logic  [       SCALE_W-1:0] larger_scale;
  logic  [       SCALE_W-1:0] distance;
  logic                       near;

  // far path
  logic  [ALIGN_W+LOST_W-1:0] smaller_spread;
  logic  [       ALIGN_W-1:0] smaller_aligned;
  logic  [         SUM_W-1:0] far_sum;

  // near path
  logic  [          NEAR_W:0] near_ab;
  logic  [        NEAR_W-1:0] near_ba;
  logic  [        NEAR_W-1:0] near_difference;
  logic                       near_sign;

  // registered between the halves
  kind_e                      kind_q;
  logic                       special_sign_q;
  logic                       subtract_q;
  logic                       near_q;
  logic                       larger_sign_q;
  logic  [       SCALE_W-1:0] larger_scale_q;
  logic  [         SUM_W-1:0] far_sum_q;
  logic  [        NEAR_W-1:0] near_difference_q;
  logic                       near_sign_q;

  logic  [         SUM_W-1:0] far_window;
  logic  [    EXPONENT_W-1:0] far_exponent;
  logic  [SCALE_W+NEAR_W-1:0] near_normalized;
  logic  [    EXPONENT_W-1:0] near_exponent;

  // rounding
  logic                       sign;
  logic  [         SUM_W-1:0] window;
  logic  [    EXPONENT_W-1:0] exponent;
  logic                       guard;
  logic                       sticky;

  kind_e                      kind_round;
  logic                       special_sign_round;
  logic                       sign_round;
  logic  [    EXPONENT_W-1:0] exponent_round;
  logic  [         SIG_W-1:0] kept_round;
  logic                       increment_round;
  logic  [              14:0] magnitude;

  function automatic logic [SCALE_W+NEAR_W-1:0] normalize(logic [NEAR_W-1:0] value,
                                                          logic [SCALE_W-1:0] budget);
    logic [SCALE_W-1:0] count;
    count = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if ((value >> (NEAR_W - (1 << stage))) == '0 && (count | SCALE_W'(1 << stage)) <= budget)
      begin
        value = value << (1 << stage);
        count = count | SCALE_W'(1 << stage);
      end
    end
    return {count, value};
  endfunction

  assign a_infinite = a[14:10] == EXP_MAX && a[9:0] == '0;
  assign b_infinite = b[14:10] == EXP_MAX && b[9:0] == '0;
  assign a_nan = a[14:10] == EXP_MAX && a[9:0] != '0;
  assign b_nan = b[14:10] == EXP_MAX && b[9:0] != '0;
  assign subtract = a[15] ^ b[15];
  assign exact_zero = (subtract && a[14:0] == b[14:0]) || (a[14:0] == '0 && b[14:0] == '0);

  // exact cancellation gives +0 unless both operands are -0
  always_comb begin
    special_sign = a[15] && b[15];
    if (a_nan || b_nan || (a_infinite && b_infinite && subtract)) begin
      kind = NOT_A_NUMBER;
    end else if (a_infinite || b_infinite) begin
      kind = INFINITE;
      special_sign = a_infinite ? a[15] : b[15];
    end else if (exact_zero) begin
      kind = ZERO;
    end else begin
      kind = FINITE;
    end
  end

  assign a_sig = {a[14:10] != '0, a[9:0]};
  assign b_sig = {b[14:10] != '0, b[9:0]};
  assign a_scale = a[14:10] == '0 ? 5'd1 : a[14:10];
  assign b_scale = b[14:10] == '0 ? 5'd1 : b[14:10];
  assign swap = b_scale > a_scale;
  assign larger_sign = swap ? b[15] : a[15];
  assign larger_sig = swap ? b_sig : a_sig;
  assign smaller_sig = swap ? a_sig : b_sig;
  assign larger_scale = swap ? b_scale : a_scale;
  assign distance = swap ? b_scale - a_scale : a_scale - b_scale;
  assign near = subtract && distance <= SCALE_W'(1);

  // far path sum
  assign smaller_spread = {smaller_sig, GUARD_W'(0), LOST_W'(0)} >> distance;
  assign smaller_aligned = smaller_spread[ALIGN_W+LOST_W-1:LOST_W]
      | ALIGN_W'(|smaller_spread[LOST_W-1:0]);
  assign far_sum = subtract ? {1'b0, larger_sig, GUARD_W'(0)} - SUM_W'(smaller_aligned)
      : {1'b0, larger_sig, GUARD_W'(0)} + SUM_W'(smaller_aligned);

  // near path difference
  assign near_ab = distance[0] ? {1'b0, larger_sig, 1'b0} - {2'b00, smaller_sig}
      : {1'b0, a_sig, 1'b0} - {1'b0, b_sig, 1'b0};
  assign near_ba = {b_sig, 1'b0} - {a_sig, 1'b0};
  assign near_difference = near_ab[NEAR_W] ? near_ba : near_ab[NEAR_W-1:0];
  assign near_sign = distance[0] ? larger_sign : (near_ab[NEAR_W] ? b[15] : a[15]);

  always_ff @(posedge clk) begin
    kind_q <= kind;
    special_sign_q <= special_sign;
    subtract_q <= subtract;
    near_q <= near;
    larger_sign_q <= larger_sign;
    larger_scale_q <= larger_scale;
    far_sum_q <= far_sum;
    near_difference_q <= near_difference;
    near_sign_q <= near_sign;
  end

  // far path renormalization by at most one binade
  always_comb begin
    if (far_sum_q[SUM_W-1]) begin
      far_window   = far_sum_q;
      far_exponent = EXPONENT_W'(larger_scale_q) + 1'b1;
    end else if (far_sum_q[SUM_W-2] || !subtract_q) begin
      far_window   = far_sum_q << 1;
      far_exponent = EXPONENT_W'(larger_scale_q);
    end else begin
      far_window   = far_sum_q << 2;
      far_exponent = EXPONENT_W'(larger_scale_q) - 1'b1;
    end
  end

  // near path normalization
  assign near_normalized = normalize(near_difference_q, larger_scale_q - 1'b1);
  assign near_exponent = EXPONENT_W'(larger_scale_q)
      - EXPONENT_W'(near_normalized[SCALE_W+NEAR_W-1:NEAR_W]);

  // round to nearest even
  assign sign = near_q ? near_sign_q : larger_sign_q;
  assign window = near_q ? {near_normalized[NEAR_W-1:0], (SUM_W - NEAR_W)'(0)} : far_window;
  assign exponent = near_q ? near_exponent : far_exponent;
  assign guard = window[SUM_W-1-SIG_W];
  assign sticky = |window[SUM_W-2-SIG_W:0];

  always_ff @(posedge clk) begin
    kind_round <= kind_q;
    special_sign_round <= special_sign_q;
    sign_round <= sign;
    exponent_round <= exponent;
    kept_round <= window[SUM_W-1-:SIG_W];
    increment_round <= guard && (sticky || window[SUM_W-SIG_W]);
  end

  assign magnitude = exponent_round > EXPONENT_W'(30) ? INFINITY
      : {kept_round[FRAC_W] ? exponent_round[4:0] : 5'd0, kept_round[FRAC_W-1:0]}
      + 15'(increment_round);

  always_comb begin
    unique case (kind_round)
      NOT_A_NUMBER: y = QUIET_NAN;
      INFINITE: y = {special_sign_round, INFINITY};
      ZERO: y = {special_sign_round, 15'd0};
      default: y = {sign_round, magnitude};
    endcase
  end

endmodule
