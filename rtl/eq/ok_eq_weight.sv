module ok_eq_weight
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // once per burst, on the reciprocal and the multiplier of the bins
    input logic start,
    // a variance is never negative, so the sign bit is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FP16_W-1:0] noise_var,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] llr_scale,
    output logic ready,
    output logic busy,
    output logic inject,
    output logic [15:0] noise_mantissa,
    input logic [15:0] recip,

    // per bin: normalized sum of |h|^2 and its exponents
    input logic [15:0] energy,
    input logic [5:0] energy_msb,
    input logic [4:0] exponent,
    output logic [WEIGHT_W-1:0] weight
);

  localparam int M_W = 16;
  localparam int EXP_W = 8;
  localparam int PRODUCT_W = 2 * M_W;
  localparam int SHIFT_MAX = PRODUCT_W + 2;
  localparam int OFFSET = 111;

  // v_m enters the reciprocal in the empty slot of the latch cycle, which reaches it 11 cycles
  // later, R(v_m) comes back 4 cycles after that and takes the multiplier for one cycle
  localparam int AT_INJECT = 10;
  localparam int AT_SCALE = 14;
  localparam int AT_FACTOR = 15;
  localparam int BURST_STAGES = 16;

  function automatic logic [5:0] msb_position(logic [PRODUCT_W-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int i = 0; i < PRODUCT_W; i++) begin
      if (value[i]) begin
        position = 6'(i);
      end
    end
    return position;
  endfunction

  // noise variance as vm * 2^(ve - 15), vm in [2^15, 2^16)
  logic [BURST_STAGES-1:0] burst_valid;
  logic signed [EXP_W-1:0] noise_exponent;
  logic noise_zero;
  logic [15:0] scale;
  logic [M_W-1:0] factor;
  logic [5:0] factor_msb;
  logic [PRODUCT_W-1:0] product1;

  assign busy   = burst_valid != '0;
  assign inject = burst_valid[AT_INJECT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid <= '0;
      ready <= 1'b0;
    end else begin
      burst_valid <= {burst_valid[BURST_STAGES-2:0], start};
      if (start) begin
        ready <= 1'b0;
      end else if (burst_valid[BURST_STAGES-1]) begin
        ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [10:0] mantissa;
    logic [ 4:0] field;
    logic [ 3:0] top;
    if (start) begin
      field = noise_var[14:10];
      mantissa = {field != '0, noise_var[9:0]};
      top = '0;
      for (int i = 0; i < 11; i++) begin
        if (mantissa[i]) begin
          top = 4'(i);
        end
      end
      noise_mantissa <= M_W'({5'b0, mantissa} << (15 - top));
      noise_exponent <= field == '0 ? EXP_W'(top) - EXP_W'(24) : EXP_W'(field) - EXP_W'(15);
      noise_zero <= noise_var[14:0] == '0;
      scale <= llr_scale;
    end
  end

  // K = llr_scale / vm, normalized to km * 2^(kp - 15)
  always_ff @(posedge clk) begin
    if (burst_valid[AT_FACTOR]) begin
      factor_msb <= msb_position(product1);
      factor <= M_W'((product1 << (PRODUCT_W - 1 - int'(msb_position(
          product1
      )))) >> (PRODUCT_W - M_W));
    end
  end

  // per bin: km * energy * 2^t, t = kp + p + 2 E - ve - 111, except in the cycle that forms K
  logic signed [EXP_W+1:0] shift1;
  logic clear1;
  logic [PRODUCT_W-1:0] shifted2;
  logic overflow2;
  logic clear2;
  logic round2;

  logic [M_W-1:0] multiplicand;
  logic [M_W-1:0] multiplier;

  assign multiplicand = burst_valid[AT_SCALE] ? scale : factor;
  assign multiplier   = burst_valid[AT_SCALE] ? recip : energy;

  always_ff @(posedge clk) begin
    product1 <= PRODUCT_W'(multiplicand) * PRODUCT_W'(multiplier);
    shift1 <= (EXP_W + 2)'(factor_msb) + (EXP_W + 2)'(energy_msb) + (EXP_W + 2)'({exponent, 1'b0}) -
        (EXP_W + 2)'(noise_exponent) - (EXP_W + 2)'(OFFSET);
    clear1 <= energy == '0 || factor == '0;
  end

  always_ff @(posedge clk) begin
    int right;
    clear2 <= clear1;
    overflow2 <= noise_zero || (shift1 > 0 && product1 != '0);
    if (shift1 >= 0) begin
      shifted2 <= product1;
      round2   <= 1'b0;
    end else begin
      right = -int'(shift1);
      if (right > SHIFT_MAX) begin
        right = SHIFT_MAX;
      end
      shifted2 <= PRODUCT_W'({1'b0, product1} >> right);
      round2   <= right <= PRODUCT_W && product1[right-1];
    end
  end

  always_ff @(posedge clk) begin
    logic [PRODUCT_W:0] rounded;
    rounded = (PRODUCT_W + 1)'(shifted2) + (PRODUCT_W + 1)'(round2);
    if (clear2) begin
      weight <= '0;
    end else if (overflow2 || rounded > (PRODUCT_W + 1)'({WEIGHT_W{1'b1}})) begin
      weight <= '1;
    end else begin
      weight <= WEIGHT_W'(rounded);
    end
  end

endmodule
