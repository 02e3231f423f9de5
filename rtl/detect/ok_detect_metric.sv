module ok_detect_metric
  import ok_pkg::*;
  import ok_fp16_pkg::*;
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

  // operands in two stages, conversion, squares, bound, compare and the pass register
  localparam int LATENCY = 2 + FP16_FROM_FIXED_LATENCY + 2 * FP16_MUL_LATENCY
      + FP16_COMPARE_LATENCY + 1;
  localparam int SKEW = FP16_MUL_LATENCY - FP16_ADD_LATENCY;
  localparam int POWER_DELAY = LATENCY - 3;
  localparam int LEAD_W = $clog2(POWER_IN_W);
  localparam int GROUP_W = 6;
  localparam int GROUPS = (POWER_IN_W + GROUP_W - 1) / GROUP_W;
  localparam int GROUP_LEAD_W = $clog2(GROUP_W);
  localparam int HALF_W = POWER_IN_W / 2;
  localparam int NORM_LEAD = 6;
  localparam int EXP_W = 8;

  // leading one by groups, and the power limit by halves
  logic [GROUPS*GROUP_W-1:0] power_groups;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][GROUP_LEAD_W-1:0] group_lead;
  logic [POWER_IN_W-1:0] limit;

  logic signed [CORR_IN_W-1:0] split_corr_re;
  logic signed [CORR_IN_W-1:0] split_corr_im;
  logic [POWER_IN_W-1:0] split_power;
  logic [GROUPS-1:0] split_any;
  logic [GROUPS-1:0][GROUP_LEAD_W-1:0] split_lead;
  logic split_high_above;
  logic split_high_equal;
  logic split_low_enough;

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
  logic [FP16_W-1:0] re_square;
  logic [FP16_W-1:0] im_square;
  logic [FP16_W-1:0] power_square;
  logic [FP16_W-1:0] corr_energy;
  logic [SKEW-1:0][FP16_W-1:0] corr_energy_delay;
  logic [FP16_W-1:0] bound;
  logic equal;
  logic greater;
  logic [LATENCY-1:0] valid;
  logic [POWER_DELAY-1:0] power_ok;

  // block exponent from the leading one of R, found within groups and then across them
  assign power_groups = (GROUPS * GROUP_W)'(power);
  assign limit = POWER_IN_W'(min_power);

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]  = power_groups[group*GROUP_W+:GROUP_W] != '0;
      group_lead[group] = '0;
      for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        if (power_groups[group*GROUP_W+bit_index]) begin
          group_lead[group] = GROUP_LEAD_W'(bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    split_corr_re <= corr_re;
    split_corr_im <= corr_im;
    split_power <= power;
    split_any <= group_any;
    split_lead <= group_lead;
    split_high_above <= power[POWER_IN_W-1:HALF_W] > limit[POWER_IN_W-1:HALF_W];
    split_high_equal <= power[POWER_IN_W-1:HALF_W] == limit[POWER_IN_W-1:HALF_W];
    split_low_enough <= power[HALF_W-1:0] >= limit[HALF_W-1:0];
  end

  always_comb begin
    lead = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (split_any[group]) begin
        lead = LEAD_W'(group * GROUP_W) + LEAD_W'(split_lead[group]);
      end
    end
  end

  always_ff @(posedge clk) begin
    scale_corr_re <= split_corr_re;
    scale_corr_im <= split_corr_im;
    scale_power <= split_power;
    power_exponent <= EXP_W'(NORM_LEAD) - EXP_W'(lead);
    corr_exponent <= EXP_W'(NORM_LEAD + 1) - EXP_W'(lead);
    enough_power <= split_any != '0 && (split_high_above || (split_high_equal && split_low_enough));
  end

  // 2P and R scaled so that R lies in [64, 128)
  ok_fp16_from_fixed_pipe #(
      .IN_W(CORR_IN_W)
  ) u_half_re (
      .clk(clk),
      .en(1'b1),
      .value(scale_corr_re),
      .exponent(corr_exponent),
      .y(half_re)
  );

  ok_fp16_from_fixed_pipe #(
      .IN_W(CORR_IN_W)
  ) u_half_im (
      .clk(clk),
      .en(1'b1),
      .value(scale_corr_im),
      .exponent(corr_exponent),
      .y(half_im)
  );

  ok_fp16_from_fixed_pipe #(
      .IN_W(POWER_IN_W + 1)
  ) u_half_power (
      .clk(clk),
      .en(1'b1),
      .value({1'b0, scale_power}),
      .exponent(power_exponent),
      .y(half_power)
  );

  // squares
  ok_fp16_mul_pipe u_re_square (
      .clk(clk),
      .en (1'b1),
      .a  (half_re),
      .b  (half_re),
      .y  (re_square)
  );

  ok_fp16_mul_pipe u_im_square (
      .clk(clk),
      .en (1'b1),
      .a  (half_im),
      .b  (half_im),
      .y  (im_square)
  );

  ok_fp16_mul_pipe u_power_square (
      .clk(clk),
      .en (1'b1),
      .a  (half_power),
      .b  (half_power),
      .y  (power_square)
  );

  // |2P|^2 against thr * R^2, the sum delayed to meet the product
  ok_fp16_add_pipe u_corr_energy (
      .clk(clk),
      .en (1'b1),
      .a  (re_square),
      .b  (im_square),
      .y  (corr_energy)
  );

  ok_fp16_mul_pipe u_bound (
      .clk(clk),
      .en (1'b1),
      .a  (threshold),
      .b  (power_square),
      .y  (bound)
  );

  always_ff @(posedge clk) begin
    corr_energy_delay <= {corr_energy_delay[SKEW-2:0], corr_energy};
  end

  // a sum of squares is never negative or NaN, so lhs >= rhs in IEEE order fails only for a
  // NaN rhs and holds for any rhs with the sign bit set
  // only lhs >= rhs is used
  /* verilator lint_off PINCONNECTEMPTY */
  ok_fp16_compare_pipe u_compare (
      .clk(clk),
      .en(1'b1),
      .a(corr_energy_delay[SKEW-1]),
      .b(bound),
      .less(),
      .equal(equal),
      .greater(greater),
      .unordered()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    pass <= power_ok[POWER_DELAY-1] && (greater || equal);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    power_ok <= {power_ok[POWER_DELAY-2:0], enough_power};
  end

  assign out_valid = valid[LATENCY-1];

endmodule
