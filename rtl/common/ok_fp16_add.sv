module ok_fp16_add (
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

  // classification
  logic                      a_infinite;
  logic                      b_infinite;
  logic                      a_nan;
  logic                      b_nan;
  logic                      subtract;
  logic                      exact_zero;

  // order by exponent
  logic [         SIG_W-1:0] a_sig;
  logic [         SIG_W-1:0] b_sig;
  logic [       SCALE_W-1:0] a_scale;
  logic [       SCALE_W-1:0] b_scale;
  logic                      swap;
  logic                      larger_sign;
  logic [         SIG_W-1:0] larger_sig;
  logic [         SIG_W-1:0] smaller_sig;
  logic [       SCALE_W-1:0] larger_scale;
  logic [       SCALE_W-1:0] distance;
  logic                      near;

  // far path
  logic [ALIGN_W+LOST_W-1:0] smaller_spread;
  logic [       ALIGN_W-1:0] smaller_aligned;
  logic [         SUM_W-1:0] far_sum;
  logic [         SUM_W-1:0] far_window;
  logic [    EXPONENT_W-1:0] far_exponent;

  // near path
  logic [          NEAR_W:0] near_ab;
  logic [        NEAR_W-1:0] near_ba;
  logic [        NEAR_W-1:0] near_difference;
  logic                      near_sign;
  logic [SCALE_W+NEAR_W-1:0] near_normalized;
  logic [    EXPONENT_W-1:0] near_exponent;

  // rounding
  logic                      sign;
  logic [         SUM_W-1:0] window;
  logic [    EXPONENT_W-1:0] exponent;
  logic [         SIG_W-1:0] kept;
  logic                      guard;
  logic                      sticky;
  logic [              14:0] magnitude;

  // shift left by the leading zero count, but by no more than budget, in
  // power-of-two stages. Returns the shift and the shifted value.
  function automatic logic [SCALE_W+NEAR_W-1:0] normalize(logic [NEAR_W-1:0] value,
                                                          logic [SCALE_W-1:0] budget);
    logic [SCALE_W-1:0] count;
    count = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      // count holds only higher powers of two, so OR is the sum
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

  // far path: addition, or subtraction of operands at least two binades apart.
  // the result moves by at most one binade either way, so no count is needed.
  assign smaller_spread = {smaller_sig, GUARD_W'(0), LOST_W'(0)} >> distance;
  assign smaller_aligned = smaller_spread[ALIGN_W+LOST_W-1:LOST_W]
      | ALIGN_W'(|smaller_spread[LOST_W-1:0]);
  assign far_sum = subtract ? {1'b0, larger_sig, GUARD_W'(0)} - SUM_W'(smaller_aligned)
      : {1'b0, larger_sig, GUARD_W'(0)} + SUM_W'(smaller_aligned);

  always_comb begin
    if (far_sum[SUM_W-1]) begin
      far_window   = far_sum;
      far_exponent = EXPONENT_W'(larger_scale) + 1'b1;
    end else if (far_sum[SUM_W-2] || !subtract) begin
      far_window   = far_sum << 1;
      far_exponent = EXPONENT_W'(larger_scale);
    end else begin
      far_window   = far_sum << 2;
      far_exponent = EXPONENT_W'(larger_scale) - 1'b1;
    end
  end

  // near path: subtraction within one binade, exact and possibly cancelling,
  // with both orders formed at once when the exponents are equal.
  assign near_ab = distance[0] ? {1'b0, larger_sig, 1'b0} - {2'b00, smaller_sig}
      : {1'b0, a_sig, 1'b0} - {1'b0, b_sig, 1'b0};
  assign near_ba = {b_sig, 1'b0} - {a_sig, 1'b0};
  assign near_difference = near_ab[NEAR_W] ? near_ba : near_ab[NEAR_W-1:0];
  assign near_sign = distance[0] ? larger_sign : (near_ab[NEAR_W] ? b[15] : a[15]);
  assign near_normalized = normalize(near_difference, larger_scale - 1'b1);
  assign near_exponent = EXPONENT_W'(larger_scale)
      - EXPONENT_W'(near_normalized[SCALE_W+NEAR_W-1:NEAR_W]);

  // round to nearest even. A clear hidden bit in kept marks a subnormal, whose
  // exponent is then always 1, and a carry out of the fraction moves into the
  // exponent field.
  assign sign = near ? near_sign : larger_sign;
  assign window = near ? {near_normalized[NEAR_W-1:0], (SUM_W - NEAR_W)'(0)} : far_window;
  assign exponent = near ? near_exponent : far_exponent;
  assign kept = window[SUM_W-1-:SIG_W];
  assign guard = window[SUM_W-1-SIG_W];
  assign sticky = |window[SUM_W-2-SIG_W:0];
  assign magnitude = exponent > EXPONENT_W'(30) ? INFINITY
      : {kept[FRAC_W] ? exponent[4:0] : 5'd0, kept[FRAC_W-1:0]} + 15'(guard && (sticky || kept[0]));

  always_comb begin
    if (a_nan || b_nan || (a_infinite && b_infinite && subtract)) begin
      y = QUIET_NAN;
    end else if (a_infinite || b_infinite) begin
      y = {a_infinite ? a[15] : b[15], INFINITY};
    end else if (exact_zero) begin
      // exact cancellation gives +0 unless both operands are -0
      y = {a[15] && b[15], 15'd0};
    end else begin
      y = {sign, magnitude};
    end
  end

endmodule
