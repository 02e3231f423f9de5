module ok_fp16_mul_pipe (
    input  logic        clk,
    input  logic        en,
    input  logic [15:0] a,
    input  logic [15:0] b,
    output logic [15:0] y
);

  localparam int FRAC_W = 10;
  localparam int SIG_W = FRAC_W + 1;
  localparam int LOW_W = 6;
  localparam int HIGH_W = SIG_W - LOW_W;
  localparam int PRODUCT_W = 2 * SIG_W;
  localparam int SPLIT_W = 8;
  localparam int UPPER_W = PRODUCT_W - LOW_W - SPLIT_W;
  localparam int LOST_W = 32;
  localparam int SCALE_W = 6;
  localparam int STAGES = 5;
  localparam int FIRST_STAGES = 2;
  localparam logic [4:0] EXP_MAX = 5'd31;
  localparam logic [14:0] INFINITY = 15'h7c00;
  localparam logic [15:0] QUIET_NAN = 16'h7e00;

  typedef enum logic [1:0] {
    FINITE,
    NOT_A_NUMBER,
    INFINITE,
    ZERO
  } kind_e;

  // unpack and partial products
  kind_e                         unpack_kind;
  logic                          unpack_sign;
  logic  [          SCALE_W-1:0] unpack_scale_sum;
  logic  [            SIG_W-1:0] unpack_a_sig;
  logic  [            SIG_W-1:0] unpack_b_sig;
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

  kind_e                         part_kind;
  logic                          part_sign;
  logic  [          SCALE_W-1:0] part_scale_sum;
  logic  [      SIG_W+LOW_W-1:0] part_low;
  logic  [     SIG_W+HIGH_W-1:0] part_high;

  // product and the exponent range
  logic  [            SPLIT_W:0] lower;
  logic                          carry;
  logic  [          UPPER_W-1:0] upper;
  logic  [          UPPER_W-1:0] upper_carry;
  logic  [          SCALE_W-1:0] scale_sum;
  logic                          underflow;

  kind_e                         product_kind;
  logic                          product_sign;
  logic  [          SCALE_W-1:0] product_scale_sum;
  logic                          product_underflow;
  logic  [          SCALE_W-1:0] product_budget;
  logic  [          SCALE_W-1:0] product_right_shift;
  logic  [        PRODUCT_W-1:0] product;

  // normalization, or the shift into the subnormal range
  logic  [ PRODUCT_W+LOST_W-1:0] spread;

  kind_e                         shift_kind;
  logic                          shift_sign;
  logic  [          SCALE_W-1:0] shift_scale_sum;
  logic                          shift_underflow;
  logic  [          SCALE_W-1:0] shift_budget;
  logic  [SCALE_W+PRODUCT_W-1:0] shift_partial;
  logic  [        PRODUCT_W-1:0] shift_subnormal;
  logic                          shift_lost;

  kind_e                         normal_kind;
  logic                          normal_sign;
  logic  [          SCALE_W-1:0] normal_scale_sum;
  logic                          normal_underflow;
  logic  [SCALE_W+PRODUCT_W-1:0] normal_normalized;
  logic  [        PRODUCT_W-1:0] normal_subnormal;
  logic                          normal_lost;

  // rounding
  logic  [        PRODUCT_W-1:0] significand;
  logic  [          SCALE_W-1:0] exponent;
  logic                          guard;
  logic                          sticky;

  kind_e                         round_kind;
  logic                          round_sign;
  logic  [          SCALE_W-1:0] round_exponent;
  logic  [            SIG_W-1:0] round_kept;
  logic                          round_increment;
  logic  [                 14:0] magnitude;

  // shift left by the leading zero count, but by no more than budget, in power-of-two
  // steps from the largest down to 2^last. The count so far enters with the value.
  function automatic logic [SCALE_W+PRODUCT_W-1:0] normalize(
      logic [SCALE_W+PRODUCT_W-1:0] partial, logic [SCALE_W-1:0] budget, int first, int last);
    logic [  SCALE_W-1:0] count;
    logic [PRODUCT_W-1:0] value;
    {count, value} = partial;
    for (int stage = first; stage >= last; stage--) begin
      if ((value >> (PRODUCT_W - (1 << stage))) == '0
          && (count | SCALE_W'(1 << stage)) <= budget) begin
        value = value << (1 << stage);
        count = count | SCALE_W'(1 << stage);
      end
    end
    return {count, value};
  endfunction

  // stage 1: unpack and classify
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
    if (en) begin
      unpack_kind <= kind;
      unpack_sign <= a[15] ^ b[15];
      unpack_scale_sum <= SCALE_W'(a_scale) + SCALE_W'(b_scale);
      unpack_a_sig <= a_sig;
      unpack_b_sig <= b_sig;
    end
  end

  // stage 2: two partial products
  always_ff @(posedge clk) begin
    if (en) begin
      part_kind <= unpack_kind;
      part_sign <= unpack_sign;
      part_scale_sum <= unpack_scale_sum;
      part_low <= unpack_a_sig * unpack_b_sig[LOW_W-1:0];
      part_high <= unpack_a_sig * unpack_b_sig[SIG_W-1:LOW_W];
    end
  end

  // stage 3: add the partial products, with the upper half formed for both carries. The top
  // product bit sits at biased exponent
  // scale_sum - 14. At or above 15 the product is normalized within that range, below it is
  // shifted right into the subnormal range by an amount known from the exponents alone.
  assign scale_sum = part_scale_sum;
  assign lower = part_low[LOW_W+SPLIT_W-1:LOW_W] + part_high[SPLIT_W-1:0];
  assign carry = lower[SPLIT_W];
  assign upper = part_high[SIG_W+HIGH_W-1:SPLIT_W] + UPPER_W'(part_low[SIG_W+LOW_W-1:LOW_W+SPLIT_W]);
  assign upper_carry = upper + 1'b1;
  assign underflow = scale_sum < SCALE_W'(15);

  always_ff @(posedge clk) begin
    if (en) begin
      product_kind <= part_kind;
      product_sign <= part_sign;
      product_scale_sum <= scale_sum;
      product_underflow <= underflow;
      product_budget <= underflow ? '0 : scale_sum - SCALE_W'(15);
      product_right_shift <= underflow ? SCALE_W'(15) - scale_sum : '0;
      product <= {carry ? upper_carry : upper, lower[SPLIT_W-1:0], part_low[LOW_W-1:0]};
    end
  end

  // stage 4: the larger normalization steps, and the subnormal shift
  assign spread = {product, LOST_W'(0)} >> product_right_shift;

  always_ff @(posedge clk) begin
    if (en) begin
      shift_kind <= product_kind;
      shift_sign <= product_sign;
      shift_scale_sum <= product_scale_sum;
      shift_underflow <= product_underflow;
      shift_budget <= product_budget;
      shift_partial <= normalize(
          {SCALE_W'(0), product}, product_budget, STAGES - 1, STAGES - FIRST_STAGES
      );
      shift_subnormal <= spread[PRODUCT_W+LOST_W-1:LOST_W];
      shift_lost <= |spread[LOST_W-1:0];
    end
  end

  // stage 5: the smaller normalization steps
  always_ff @(posedge clk) begin
    if (en) begin
      normal_kind <= shift_kind;
      normal_sign <= shift_sign;
      normal_scale_sum <= shift_scale_sum;
      normal_underflow <= shift_underflow;
      normal_normalized <= normalize(shift_partial, shift_budget, STAGES - FIRST_STAGES - 1, 0);
      normal_subnormal <= shift_subnormal;
      normal_lost <= shift_lost;
    end
  end

  // stage 6: exponent and the rounding decision
  assign significand = normal_underflow ? normal_subnormal : normal_normalized[PRODUCT_W-1:0];
  assign exponent = normal_underflow ? SCALE_W'(1)
      : normal_scale_sum - SCALE_W'(14) - normal_normalized[SCALE_W+PRODUCT_W-1:PRODUCT_W];
  assign guard = significand[PRODUCT_W-1-SIG_W];
  assign sticky = |significand[PRODUCT_W-2-SIG_W:0] || (normal_underflow && normal_lost);

  always_ff @(posedge clk) begin
    if (en) begin
      round_kind <= normal_kind;
      round_sign <= normal_sign;
      round_exponent <= exponent;
      round_kept <= significand[PRODUCT_W-1-:SIG_W];
      round_increment <= guard && (sticky || significand[PRODUCT_W-SIG_W]);
    end
  end

  // stage 7: round and pack. A clear hidden bit marks a subnormal, and a carry out of the
  // fraction moves into the exponent field.
  assign magnitude = round_exponent > SCALE_W'(30) ? INFINITY
      : {round_kept[FRAC_W] ? round_exponent[4:0] : 5'd0, round_kept[FRAC_W-1:0]}
      + 15'(round_increment);

  always_ff @(posedge clk) begin
    if (en) begin
      unique case (round_kind)
        NOT_A_NUMBER: y <= QUIET_NAN;
        INFINITE: y <= {round_sign, INFINITY};
        ZERO: y <= {round_sign, 15'd0};
        default: y <= {round_sign, magnitude};
      endcase
    end
  end

endmodule
