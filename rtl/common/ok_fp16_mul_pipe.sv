module ok_fp16_mul_pipe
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
  localparam int SLICE_W = 4;
  localparam int TOP_W = SIG_W - 2 * SLICE_W;
  localparam int PRODUCT_W = 2 * SIG_W;
  localparam int SPLIT_W = PRODUCT_W / 2;
  localparam int LOST_W = 32;
  localparam int SCALE_W = 6;
  localparam int STAGES = 5;
  localparam int FIRST_STAGES = 2;
  localparam logic [4:0] EXP_MAX = 5'd31;

  // unpack and partial products
  fp16_kind_e                         unpack_kind;
  logic                               unpack_sign;
  logic       [          SCALE_W-1:0] unpack_scale_sum;
  logic       [            SIG_W-1:0] unpack_a_sig;
  logic       [            SIG_W-1:0] unpack_b_sig;
  logic                               a_zero;
  logic                               b_zero;
  logic                               a_infinite;
  logic                               b_infinite;
  logic                               a_nan;
  logic                               b_nan;
  logic       [            SIG_W-1:0] a_sig;
  logic       [            SIG_W-1:0] b_sig;
  logic       [                  4:0] a_scale;
  logic       [                  4:0] b_scale;
  fp16_kind_e                         kind;

  fp16_kind_e                         part_kind;
  logic                               part_sign;
  logic       [          SCALE_W-1:0] part_scale_sum;
  logic       [    SIG_W+SLICE_W-1:0] part_low;
  logic       [    SIG_W+SLICE_W-1:0] part_middle;
  logic       [      SIG_W+TOP_W-1:0] part_high;

  // product and the exponent range
  logic       [        PRODUCT_W-1:0] low_term;
  logic       [        PRODUCT_W-1:0] middle_term;
  logic       [        PRODUCT_W-1:0] high_term;
  logic       [        PRODUCT_W-1:0] sum_bits;
  logic       [        PRODUCT_W-1:0] carry_bits;
  logic       [            SPLIT_W:0] lower;
  logic       [PRODUCT_W-SPLIT_W-1:0] upper;
  logic       [PRODUCT_W-SPLIT_W-1:0] upper_carry;
  logic       [          SCALE_W-1:0] scale_sum;
  logic                               underflow;

  fp16_kind_e                         product_kind;
  logic                               product_sign;
  logic       [          SCALE_W-1:0] product_scale_sum;
  logic                               product_underflow;
  logic       [          SCALE_W-1:0] product_budget;
  logic       [          SCALE_W-1:0] product_right_shift;
  logic       [        PRODUCT_W-1:0] product;

  // normalization, or the shift into the subnormal range
  logic       [ PRODUCT_W+LOST_W-1:0] spread;

  fp16_kind_e                         shift_kind;
  logic                               shift_sign;
  logic       [          SCALE_W-1:0] shift_scale_sum;
  logic                               shift_underflow;
  logic       [          SCALE_W-1:0] shift_budget;
  logic       [SCALE_W+PRODUCT_W-1:0] shift_partial;
  logic       [        PRODUCT_W-1:0] shift_subnormal;
  logic                               shift_lost;

  fp16_kind_e                         normal_kind;
  logic                               normal_sign;
  logic       [          SCALE_W-1:0] normal_scale_sum;
  logic                               normal_underflow;
  logic       [SCALE_W+PRODUCT_W-1:0] normal_normalized;
  logic       [        PRODUCT_W-1:0] normal_subnormal;
  logic                               normal_lost;

  // rounding
  logic       [        PRODUCT_W-1:0] significand;
  logic       [          SCALE_W-1:0] exponent;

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
      kind = FP16_NOT_A_NUMBER;
    end else if (a_infinite || b_infinite) begin
      kind = FP16_INFINITE;
    end else if (a_zero || b_zero) begin
      kind = FP16_ZERO;
    end else begin
      kind = FP16_FINITE;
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

  // stage 2: three partial products
  always_ff @(posedge clk) begin
    if (en) begin
      part_kind <= unpack_kind;
      part_sign <= unpack_sign;
      part_scale_sum <= unpack_scale_sum;
      part_low <= unpack_a_sig * unpack_b_sig[SLICE_W-1:0];
      part_middle <= unpack_a_sig * unpack_b_sig[2*SLICE_W-1:SLICE_W];
      part_high <= unpack_a_sig * unpack_b_sig[SIG_W-1:2*SLICE_W];
    end
  end

  // stage 3: reduce the partial products to two words, then add them with the upper half
  // formed for both carries. The top
  // product bit sits at biased exponent
  // scale_sum - 14. At or above 15 the product is normalized within that range, below it is
  // shifted right into the subnormal range by an amount known from the exponents alone.
  assign scale_sum = part_scale_sum;
  assign low_term = PRODUCT_W'(part_low);
  assign middle_term = PRODUCT_W'(part_middle) << SLICE_W;
  assign high_term = PRODUCT_W'(part_high) << (2 * SLICE_W);
  assign sum_bits = low_term ^ middle_term ^ high_term;
  assign carry_bits = ((low_term & middle_term) | (low_term & high_term)
      | (middle_term & high_term)) << 1;
  assign lower = sum_bits[SPLIT_W-1:0] + carry_bits[SPLIT_W-1:0];
  assign upper = sum_bits[PRODUCT_W-1:SPLIT_W] + carry_bits[PRODUCT_W-1:SPLIT_W];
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
      product <= {lower[SPLIT_W] ? upper_carry : upper, lower[SPLIT_W-1:0]};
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

  // stages 6 and 7: exponent, rounding and packing
  assign significand = normal_underflow ? normal_subnormal : normal_normalized[PRODUCT_W-1:0];
  assign exponent = normal_underflow ? SCALE_W'(1)
      : normal_scale_sum - SCALE_W'(14) - normal_normalized[SCALE_W+PRODUCT_W-1:PRODUCT_W];

  ok_fp16_round_pipe #(
      .WINDOW_W  (PRODUCT_W),
      .EXPONENT_W(SCALE_W + 1)
  ) u_round (
      .clk     (clk),
      .en      (en),
      .kind    (normal_kind),
      .sign    (normal_sign),
      .exponent({1'b0, exponent}),
      .window  (significand),
      .sticky  (normal_underflow && normal_lost),
      .y       (y)
  );

endmodule
