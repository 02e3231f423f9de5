module ok_fp16_add_pipe
  import ok_fp16_pkg::*;
(
    input  logic        clk,
    input  logic        en,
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

  typedef struct packed {
    fp16_kind_e kind;
    logic special_sign;
  } special_t;

  // classify and order
  logic                          a_infinite;
  logic                          b_infinite;
  logic                          a_nan;
  logic                          b_nan;
  logic                          subtract;
  logic                          exact_zero;
  special_t                      special;
  logic     [         SIG_W-1:0] a_sig;
  logic     [         SIG_W-1:0] b_sig;
  logic     [       SCALE_W-1:0] a_scale;
  logic     [       SCALE_W-1:0] b_scale;
  logic                          swap;

  special_t                      order_special;
  logic                          order_subtract;
  logic                          order_near;
  logic                          order_a_sign;
  logic                          order_b_sign;
  logic                          order_larger_sign;
  logic     [         SIG_W-1:0] order_a_sig;
  logic     [         SIG_W-1:0] order_b_sig;
  logic     [         SIG_W-1:0] order_larger_sig;
  logic     [         SIG_W-1:0] order_smaller_sig;
  logic     [       SCALE_W-1:0] order_larger_scale;
  logic     [       SCALE_W-1:0] order_distance;

  // align, and the near difference
  logic     [ALIGN_W+LOST_W-1:0] smaller_spread;
  logic     [          NEAR_W:0] near_ab;
  logic     [        NEAR_W-1:0] near_ba;

  special_t                      align_special;
  logic                          align_subtract;
  logic                          align_near;
  logic                          align_larger_sign;
  logic     [         SIG_W-1:0] align_larger_sig;
  logic     [       ALIGN_W-1:0] align_smaller;
  logic                          align_low_zero;
  logic     [       SCALE_W-1:0] align_larger_scale;
  logic     [        NEAR_W-1:0] align_difference;
  logic                          align_near_sign;

  // far sum and near normalization
  logic     [       GUARD_W-1:0] borrows;
  logic     [       GUARD_W-1:0] far_low;
  logic     [           SIG_W:0] far_high;
  special_t                      sum_special;
  logic                          sum_subtract;
  logic                          sum_near;
  logic                          sum_larger_sign;
  logic                          sum_near_sign;
  logic     [       SCALE_W-1:0] sum_larger_scale;
  logic     [         SUM_W-1:0] sum_far;
  logic     [SCALE_W+NEAR_W-1:0] sum_normalized;

  // rounding
  logic     [         SUM_W-1:0] far_window;
  logic     [    EXPONENT_W-1:0] far_exponent;
  logic     [    EXPONENT_W-1:0] near_exponent;
  logic     [         SUM_W-1:0] window;
  logic     [    EXPONENT_W-1:0] exponent;
  logic                          sign;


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

  // stage 1: classify and order by exponent
  assign a_infinite = a[14:10] == EXP_MAX && a[9:0] == '0;
  assign b_infinite = b[14:10] == EXP_MAX && b[9:0] == '0;
  assign a_nan = a[14:10] == EXP_MAX && a[9:0] != '0;
  assign b_nan = b[14:10] == EXP_MAX && b[9:0] != '0;
  assign subtract = a[15] ^ b[15];
  assign exact_zero = (subtract && a[14:0] == b[14:0]) || (a[14:0] == '0 && b[14:0] == '0);

  // exact cancellation gives +0 unless both operands are -0
  always_comb begin
    special.special_sign = a[15] && b[15];
    if (a_nan || b_nan || (a_infinite && b_infinite && subtract)) begin
      special.kind = FP16_NOT_A_NUMBER;
    end else if (a_infinite || b_infinite) begin
      special.kind = FP16_INFINITE;
      special.special_sign = a_infinite ? a[15] : b[15];
    end else if (exact_zero) begin
      special.kind = FP16_ZERO;
    end else begin
      special.kind = FP16_FINITE;
    end
  end

  assign a_sig = {a[14:10] != '0, a[9:0]};
  assign b_sig = {b[14:10] != '0, b[9:0]};
  assign a_scale = a[14:10] == '0 ? 5'd1 : a[14:10];
  assign b_scale = b[14:10] == '0 ? 5'd1 : b[14:10];
  assign swap = b_scale > a_scale;

  always_ff @(posedge clk) begin
    if (en) begin
      order_special <= special;
      order_subtract <= subtract;
      order_near <= subtract && (swap ? b_scale - a_scale : a_scale - b_scale) <= SCALE_W'(1);
      order_a_sign <= a[15];
      order_b_sign <= b[15];
      order_larger_sign <= swap ? b[15] : a[15];
      order_a_sig <= a_sig;
      order_b_sig <= b_sig;
      order_larger_sig <= swap ? b_sig : a_sig;
      order_smaller_sig <= swap ? a_sig : b_sig;
      order_larger_scale <= swap ? b_scale : a_scale;
      order_distance <= swap ? b_scale - a_scale : a_scale - b_scale;
    end
  end

  // stage 2: align the smaller operand, and subtract within one binade both ways
  assign smaller_spread = {order_smaller_sig, GUARD_W'(0), LOST_W'(0)} >> order_distance;
  assign near_ab = order_distance[0]
      ? {1'b0, order_larger_sig, 1'b0} - {2'b00, order_smaller_sig}
      : {1'b0, order_a_sig, 1'b0} - {1'b0, order_b_sig, 1'b0};
  assign near_ba = {order_b_sig, 1'b0} - {order_a_sig, 1'b0};

  always_ff @(posedge clk) begin
    if (en) begin
      align_special <= order_special;
      align_subtract <= order_subtract;
      align_near <= order_near;
      align_larger_sign <= order_larger_sign;
      align_larger_sig <= order_larger_sig;
      align_smaller <= smaller_spread[ALIGN_W+LOST_W-1:LOST_W]
          | ALIGN_W'(|smaller_spread[LOST_W-1:0]);
      align_low_zero <= smaller_spread[LOST_W+GUARD_W-1:0] == '0;
      align_larger_scale <= order_larger_scale;
      align_difference <= near_ab[NEAR_W] ? near_ba : near_ab[NEAR_W-1:0];
      align_near_sign <= order_distance[0] ? order_larger_sign
          : (near_ab[NEAR_W] ? order_b_sign : order_a_sign);
    end
  end

  // stage 3: far sum, near normalization. The larger operand has no bits in the guard field,
  // so only the field above it needs an adder, with a borrow when the guard field is not zero.
  // Negation leaves a bit unchanged when every bit below it is zero and inverts it otherwise.
  assign borrows = GUARD_W'(below_any(PREFIX_W'(align_smaller[GUARD_W-1:0])));
  assign far_low = align_smaller[GUARD_W-1:0] ^ ({GUARD_W{align_subtract}} & borrows);

  assign far_high = {1'b0, align_larger_sig}
      + (align_subtract ? {1'b1, ~align_smaller[ALIGN_W-1:GUARD_W]}
      : {1'b0, align_smaller[ALIGN_W-1:GUARD_W]})
      + (SIG_W + 1)'(align_subtract && align_low_zero);

  always_ff @(posedge clk) begin
    if (en) begin
      sum_special <= align_special;
      sum_subtract <= align_subtract;
      sum_near <= align_near;
      sum_larger_sign <= align_larger_sign;
      sum_near_sign <= align_near_sign;
      sum_larger_scale <= align_larger_scale;
      sum_far <= {far_high, far_low};
      sum_normalized <= normalize(align_difference, align_larger_scale - 1'b1);
    end
  end

  // stage 4: pick the path, then round and pack in stages 4 and 5
  always_comb begin
    if (sum_far[SUM_W-1]) begin
      far_window   = sum_far;
      far_exponent = EXPONENT_W'(sum_larger_scale) + 1'b1;
    end else if (sum_far[SUM_W-2] || !sum_subtract) begin
      far_window   = sum_far << 1;
      far_exponent = EXPONENT_W'(sum_larger_scale);
    end else begin
      far_window   = sum_far << 2;
      far_exponent = EXPONENT_W'(sum_larger_scale) - 1'b1;
    end
  end

  assign near_exponent = EXPONENT_W'(sum_larger_scale)
      - EXPONENT_W'(sum_normalized[SCALE_W+NEAR_W-1:NEAR_W]);
  assign window = sum_near ? {sum_normalized[NEAR_W-1:0], (SUM_W - NEAR_W)'(0)} : far_window;
  assign exponent = sum_near ? near_exponent : far_exponent;
  assign sign = sum_special.kind != FP16_FINITE ? sum_special.special_sign
      : (sum_near ? sum_near_sign : sum_larger_sign);

  ok_fp16_round_pipe #(
      .WINDOW_W  (SUM_W),
      .EXPONENT_W(EXPONENT_W + 1)
  ) u_round (
      .clk     (clk),
      .en      (en),
      .kind    (sum_special.kind),
      .sign    (sign),
      .exponent({1'b0, exponent}),
      .window  (window),
      .sticky  (1'b0),
      .y       (y)
  );

endmodule
