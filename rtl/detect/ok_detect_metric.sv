module ok_detect_metric
  import ok_pkg::*;
#(
    parameter int CORR_IN_W  = CORR_W,
    parameter int POWER_IN_W = CORR_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic signed [ CORR_IN_W-1:0] corr_re,
    input  logic signed [ CORR_IN_W-1:0] corr_im,
    input  logic        [POWER_IN_W-1:0] power,
    input  logic        [    FP16_W-1:0] threshold,
    input  logic        [          31:0] min_power,
    output logic                         out_valid,
    output logic                         pass
);

  localparam int LATENCY = 11;
  localparam int LEAD_W = $clog2(POWER_IN_W);
  localparam int NORM_LEAD = 6;
  localparam int EXP_W = 8;

  logic [LEAD_W-1:0] lead;
  logic signed [CORR_IN_W-1:0] scale_corr_re;
  logic signed [CORR_IN_W-1:0] scale_corr_im;
  logic [POWER_IN_W-1:0] scale_power;
  logic signed [EXP_W-1:0] power_exponent;
  logic signed [EXP_W-1:0] corr_exponent;
  logic enough_power;

  logic [FP16_W-1:0] half_re;
  logic [FP16_W-1:0] half_im;
  logic [FP16_W-1:0] half_power;
  logic [FP16_W-1:0] half_re_q;
  logic [FP16_W-1:0] half_im_q;
  logic [FP16_W-1:0] half_power_q;
  logic [FP16_W-1:0] re_square;
  logic [FP16_W-1:0] im_square;
  logic [FP16_W-1:0] power_square;
  logic [FP16_W-1:0] re_square_q;
  logic [FP16_W-1:0] im_square_q;
  logic [FP16_W-1:0] power_square_q;
  logic [FP16_W-1:0] corr_energy;
  logic [FP16_W-1:0] bound;
  // a sum of squares is never negative, so its sign bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FP16_W-1:0] corr_energy_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP16_W-1:0] bound_q;
  logic bound_nan;
  logic [LATENCY-1:0] valid;
  logic [LATENCY-3:0] power_ok;

  // block exponent from the leading one of R
  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < POWER_IN_W; bit_index++) begin
      if (power[bit_index]) begin
        lead = LEAD_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    scale_corr_re <= corr_re;
    scale_corr_im <= corr_im;
    scale_power <= power;
    power_exponent <= EXP_W'(NORM_LEAD) - EXP_W'(lead);
    corr_exponent <= EXP_W'(NORM_LEAD + 1) - EXP_W'(lead);
    enough_power <= power != '0 && power >= POWER_IN_W'(min_power);
  end

  // 2P and R scaled so that R lies in [64, 128), each operator over two cycles
  ok_detect_fp16_from_fixed #(
      .IN_W(CORR_IN_W)
  ) u_half_re (
      .clk(clk),
      .value(scale_corr_re),
      .exponent(corr_exponent),
      .y(half_re)
  );

  ok_detect_fp16_from_fixed #(
      .IN_W(CORR_IN_W)
  ) u_half_im (
      .clk(clk),
      .value(scale_corr_im),
      .exponent(corr_exponent),
      .y(half_im)
  );

  ok_detect_fp16_from_fixed #(
      .IN_W(POWER_IN_W + 1)
  ) u_half_power (
      .clk(clk),
      .value({1'b0, scale_power}),
      .exponent(power_exponent),
      .y(half_power)
  );

  always_ff @(posedge clk) begin
    half_re_q <= half_re;
    half_im_q <= half_im;
    half_power_q <= half_power;
  end

  // squares
  ok_detect_fp16_mul u_re_square (
      .clk(clk),
      .a  (half_re_q),
      .b  (half_re_q),
      .y  (re_square)
  );

  ok_detect_fp16_mul u_im_square (
      .clk(clk),
      .a  (half_im_q),
      .b  (half_im_q),
      .y  (im_square)
  );

  ok_detect_fp16_mul u_power_square (
      .clk(clk),
      .a  (half_power_q),
      .b  (half_power_q),
      .y  (power_square)
  );

  always_ff @(posedge clk) begin
    re_square_q <= re_square;
    im_square_q <= im_square;
    power_square_q <= power_square;
  end

  // |2P|^2 against thr * R^2
  ok_detect_fp16_add u_corr_energy (
      .clk(clk),
      .a  (re_square_q),
      .b  (im_square_q),
      .y  (corr_energy)
  );

  ok_detect_fp16_mul u_bound (
      .clk(clk),
      .a  (threshold),
      .b  (power_square_q),
      .y  (bound)
  );

  always_ff @(posedge clk) begin
    corr_energy_q <= corr_energy;
    bound_q <= bound;
  end

  assign bound_nan = bound_q[14:10] == 5'h1f && bound_q[9:0] != '0;

  always_ff @(posedge clk) begin
    pass <= power_ok[LATENCY-3] && !bound_nan
        && (bound_q[15] || corr_energy_q[14:0] >= bound_q[14:0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    power_ok <= {power_ok[LATENCY-4:0], enough_power};
  end

  assign out_valid = valid[LATENCY-1];

endmodule
