module ok_chest_stats
  import ok_pkg::*;
  import ok_fp16_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_start,
    input logic               in_last,
    input logic               in_used,
    input logic [        1:0] in_weight,
    input sum_t [   NANT-1:0] in_sum,
    input sum_t [   NANT-1:0] in_diff,
    input logic               two_ant,
    input logic [RECIP_W-1:0] used_recip,

    output logic [FP16_W-1:0] noise_var,
    output logic [FP16_W-1:0] snr,

    output logic busy
);

  localparam int SQUARE_W = 2 * STAT_W;
  localparam int TERM_W = SQUARE_W + 2;
  localparam int LEAD_W = $clog2(ACC_W);
  localparam int EXP_W = 8;
  localparam int SEEDS = 1 << SEED_BITS;
  localparam int SEED_W = MANT_W;
  localparam int NEWTON_W = 2 * MANT_W;
  localparam int RECIP_OUT_W = MANT_W + 1;
  localparam int NOISE_PRODUCT_W = MANT_W + RECIP_W + 1;
  localparam int SNR_PRODUCT_W = MANT_W + RECIP_OUT_W + 1;
  localparam int SHARED_B_W = NEWTON_W + 1;
  localparam int SHARED_W = MANT_W + SHARED_B_W;
  // the last term can move the leading one, so the SNR product settles eight stages after it
  localparam int FINISH_STAGES = 9 + FP16_FROM_FIXED_LATENCY;
  localparam int DIFF_SHIFT = COPY_FRAC - 2;
  localparam int SUM_SHIFT = COPY_FRAC + 1;
  localparam logic signed [SUM_W-1:0] STAT_MAX = SUM_W'((1 << (STAT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] STAT_MIN = -STAT_MAX - 1;
  localparam logic signed [EXP_W-1:0] NOISE_BIAS = EXP_W'(37);
  localparam logic signed [EXP_W-1:0] SNR_BIAS = EXP_W'(26);
  localparam logic [FP16_W-1:0] HALF_MAX = 16'h7bff;

  typedef logic [SEED_W-1:0] seed_table_t[SEEDS];

  // round(2^24 / (257 + 2i)), the reciprocal at the centre of each seed interval
  function automatic seed_table_t build_seeds();
    seed_table_t result;
    for (int i = 0; i < SEEDS; i++) begin
      int divisor;
      divisor   = 2 * SEEDS + 1 + 2 * i;
      result[i] = SEED_W'(((1 << 25) + divisor) / (2 * divisor));
    end
    return result;
  endfunction

  localparam seed_table_t SEED_TABLE = build_seeds();

  function automatic logic signed [STAT_W-1:0] reduce(logic signed [SUM_W-1:0] value, int shift);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1 <<< (shift - 1))) >>> shift;
    if (rounded > STAT_MAX) begin
      return STAT_MAX[STAT_W-1:0];
    end else if (rounded < STAT_MIN) begin
      return STAT_MIN[STAT_W-1:0];
    end
    return rounded[STAT_W-1:0];
  endfunction

  // a squarer needs about half the partial products of a general multiplier
  function automatic logic [SQUARE_W-1:0] square(logic signed [STAT_W-1:0] value);
    logic [  STAT_W-1:0] magnitude;
    logic [SQUARE_W-1:0] total;
    magnitude = value < 0 ? STAT_W'(-value) : STAT_W'(value);
    total = '0;
    for (int i = 0; i < STAT_W; i++) begin
      total = total + ({SQUARE_W{magnitude[i]}} & ((SQUARE_W'(1) << (2 * i))
          | ((SQUARE_W'(magnitude) >> (i + 1)) << (2 * i + 2))));
    end
    return total;
  endfunction

  function automatic logic [LEAD_W-1:0] leading_one(logic [ACC_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (value[i]) begin
        position = LEAD_W'(i);
      end
    end
    return position;
  endfunction

  function automatic logic [MANT_W-1:0] mantissa(logic [ACC_W-1:0] value, logic [LEAD_W-1:0] lead);
    if (lead >= LEAD_W'(MANT_W - 1)) begin
      return MANT_W'(value >> (lead - LEAD_W'(MANT_W - 1)));
    end
    return MANT_W'(value << (LEAD_W'(MANT_W - 1) - lead));
  endfunction

  function automatic logic [FP16_W-1:0] clamp_half(logic [FP16_W-1:0] value);
    if (value[14:10] == 5'h1f) begin
      return {value[15], 15'h7bff};
    end
    return value;
  endfunction

  // per-bin terms
  logic [3:1] valid;
  logic [2:1] used;
  logic [3:1] start;
  logic [3:1] last;
  logic [1:0] weight_s1;
  logic [1:0] weight_s2;
  stat_t [NANT-1:0] diff_q;
  stat_t [NANT-1:0] sum_q;
  logic [SQUARE_W-1:0] diff_square[NANT][2];
  logic [SQUARE_W-1:0] sum_square[NANT][2];
  logic [TERM_W-1:0] noise_term;
  logic [TERM_W-1:0] power_term;
  logic [TERM_W-1:0] noise_s3;
  logic [TERM_W-1:0] power_s3;
  logic two_ant_s2;

  // sums over the job
  logic [ACC_W-1:0] noise_sum;
  logic [ACC_W-1:0] power_sum;

  // results
  logic done;
  logic [FINISH_STAGES:1] finish;
  logic [LEAD_W-1:0] noise_lead;
  logic [LEAD_W-1:0] power_lead;
  logic noise_zero;
  logic [MANT_W-1:0] noise_mant;
  logic [MANT_W-1:0] power_mant;
  logic signed [EXP_W-1:0] noise_exp;
  logic signed [EXP_W-1:0] power_exp;
  logic [SEED_W-1:0] seed;
  logic [NOISE_PRODUCT_W-1:0] noise_product;
  logic [NEWTON_W-1:0] newton_product;
  logic [NEWTON_W:0] correction;
  logic [SEED_W-1:0] seed_s6;
  logic [RECIP_OUT_W-1:0] reciprocal;
  logic [SNR_PRODUCT_W-1:0] snr_product;
  logic [MANT_W-1:0] shared_a;
  logic [SHARED_B_W-1:0] shared_b;
  logic [SHARED_W-1:0] shared_product;
  logic [FP16_W-1:0] noise_half;
  logic [FP16_W-1:0] snr_half;
  logic signed [EXP_W-1:0] noise_scale;
  logic signed [EXP_W-1:0] snr_scale;
  logic [FP16_W-1:0] noise_half_raw;
  logic [FP16_W-1:0] snr_half_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[2:1], in_valid};
    end
  end

  // reduce to 18 bits
  always_ff @(posedge clk) begin
    used <= {used[1], in_used};
    start <= {start[2:1], in_start};
    last <= {last[2:1], in_last};
    weight_s1 <= in_weight;
    weight_s2 <= weight_s1;
    for (int a = 0; a < NANT; a++) begin
      diff_q[a].re <= reduce(in_diff[a].re, DIFF_SHIFT);
      diff_q[a].im <= reduce(in_diff[a].im, DIFF_SHIFT);
      sum_q[a].re  <= reduce(in_sum[a].re, SUM_SHIFT);
      sum_q[a].im  <= reduce(in_sum[a].im, SUM_SHIFT);
    end
  end

  // squares
  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      diff_square[a][0] <= square(diff_q[a].re);
      diff_square[a][1] <= square(diff_q[a].im);
      sum_square[a][0]  <= square(sum_q[a].re);
      sum_square[a][1]  <= square(sum_q[a].im);
    end
    two_ant_s2 <= two_ant;
  end

  // |D|^2 q and |H|^2 over the antennas
  always_comb begin
    logic [TERM_W-1:0] antenna_noise[NANT];
    logic [TERM_W-1:0] antenna_power[NANT];
    for (int a = 0; a < NANT; a++) begin
      antenna_noise[a] = TERM_W'(diff_square[a][0]) + TERM_W'(diff_square[a][1]);
      if (weight_s2 == 2'd2) begin
        antenna_noise[a] = antenna_noise[a] << 1;
      end
      antenna_power[a] = TERM_W'(sum_square[a][0]) + TERM_W'(sum_square[a][1]);
    end
    noise_term = antenna_noise[0] + (two_ant_s2 ? antenna_noise[1] : '0);
    power_term = antenna_power[0] + (two_ant_s2 ? antenna_power[1] : '0);
  end

  always_ff @(posedge clk) begin
    noise_s3 <= used[2] ? noise_term : '0;
    power_s3 <= used[2] ? power_term : '0;
  end

  always_ff @(posedge clk) begin
    if (valid[3]) begin
      noise_sum <= (start[3] ? '0 : noise_sum) + ACC_W'(noise_s3);
      power_sum <= (start[3] ? '0 : power_sum) + ACC_W'(power_s3);
    end
  end

  // normalize, reciprocal seed and Newton step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish <= '0;
    end else begin
      finish <= {finish[FINISH_STAGES-1:1], valid[3] && last[3]};
    end
  end

  always_ff @(posedge clk) begin
    noise_lead <= leading_one(noise_sum);
    power_lead <= leading_one(power_sum);
    noise_zero <= noise_sum == '0;

    noise_mant <= mantissa(noise_sum, noise_lead);
    power_mant <= mantissa(power_sum, power_lead);
    noise_exp <= EXP_W'(noise_lead) - EXP_W'(MANT_W - 1);
    power_exp <= EXP_W'(power_lead) - EXP_W'(MANT_W - 1);

    seed <= SEED_TABLE[noise_mant[MANT_W-2-:SEED_BITS]];
    noise_half <= clamp_half(noise_half_raw);

    correction <= ((NEWTON_W + 1)'(1) << NEWTON_W) - (NEWTON_W + 1)'(newton_product);
    seed_s6 <= seed;

    snr_half <= noise_zero ? HALF_MAX : clamp_half(snr_half_raw);
  end

  // one multiplier for the four products, each in its own stage after the last term
  always_comb begin
    shared_a = noise_mant;
    shared_b = SHARED_B_W'(used_recip);
    if (finish[4]) begin
      shared_b = SHARED_B_W'(seed);
    end else if (finish[6]) begin
      shared_a = seed_s6;
      shared_b = correction;
    end else if (finish[7]) begin
      shared_a = power_mant;
      shared_b = SHARED_B_W'(reciprocal);
    end
  end

  assign shared_product = SHARED_W'(shared_a) * SHARED_W'(shared_b);

  always_ff @(posedge clk) begin
    if (finish[3]) begin
      noise_product <= NOISE_PRODUCT_W'(shared_product);
    end
    if (finish[4]) begin
      newton_product <= NEWTON_W'(shared_product);
    end
    if (finish[6]) begin
      reciprocal <= RECIP_OUT_W'(shared_product >> (NEWTON_W - 1));
    end
    if (finish[7]) begin
      snr_product <= SNR_PRODUCT_W'(shared_product);
    end
  end

  assign noise_scale = noise_exp - NOISE_BIAS - EXP_W'(two_ant);
  assign snr_scale   = power_exp - noise_exp - SNR_BIAS;

  ok_fp16_from_fixed_pipe #(
      .IN_W(NOISE_PRODUCT_W)
  ) u_noise_half (
      .clk(clk),
      .en(1'b1),
      .value(noise_product),
      .exponent(noise_scale),
      .y(noise_half_raw)
  );

  ok_fp16_from_fixed_pipe #(
      .IN_W(SNR_PRODUCT_W)
  ) u_snr_half (
      .clk(clk),
      .en(1'b1),
      .value(snr_product),
      .exponent(snr_scale),
      .y(snr_half_raw)
  );

  // results hold until the next copy 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      noise_var <= '0;
      snr <= '0;
    end else begin
      done <= finish[FINISH_STAGES];
      if (finish[FINISH_STAGES]) begin
        noise_var <= noise_half;
        snr <= snr_half;
      end
    end
  end

  assign busy = |valid || |finish || done;

endmodule
