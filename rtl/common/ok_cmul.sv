module ok_cmul #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 16,
    parameter int SHIFT = 15,
    parameter bit CONJ_B = 1'b0
) (
    input  logic                    clk,
    input  logic                    en,
    input  logic signed [  A_W-1:0] a_re,
    input  logic signed [  A_W-1:0] a_im,
    input  logic signed [  B_W-1:0] b_re,
    input  logic signed [  B_W-1:0] b_im,
    output logic signed [OUT_W-1:0] p_re,
    output logic signed [OUT_W-1:0] p_im
);

  localparam int PRODUCT_W = A_W + B_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int ROUND_W = SUM_W + 1;
  localparam int SHIFTED_W = ROUND_W - SHIFT;
  localparam logic signed [ROUND_W-1:0] HALF = SHIFT > 0 ? ROUND_W'(1) <<< (SHIFT - 1) : '0;

  logic signed [PRODUCT_W-1:0] re_re;
  logic signed [PRODUCT_W-1:0] im_im;
  logic signed [PRODUCT_W-1:0] re_im;
  logic signed [PRODUCT_W-1:0] im_re;
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;
  logic signed [  ROUND_W-1:0] rounded_re;
  logic signed [  ROUND_W-1:0] rounded_im;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  if (SHIFTED_W > ok_pkg::SATURATE_W || OUT_W > ok_pkg::SATURATE_W) begin : g_width_error
    $error("ok_cmul saturates values and outputs of at most ok_pkg::SATURATE_W bits");
  end

  // partial products
  always_ff @(posedge clk) begin
    if (en) begin
      re_re <= a_re * b_re;
      im_im <= a_im * b_im;
      re_im <= a_re * b_im;
      im_re <= a_im * b_re;
    end
  end

  // sums
  logic signed [SUM_W-1:0] left_re;
  logic signed [SUM_W-1:0] left_im;
  logic signed [SUM_W-1:0] right_re;
  logic signed [SUM_W-1:0] right_im;
  logic [SUM_W-1:0] total_re;
  logic [SUM_W-1:0] total_im;

  assign left_re  = SUM_W'(re_re);
  assign left_im  = SUM_W'(im_re);
  assign right_re = CONJ_B ? SUM_W'(im_im) : ~SUM_W'(im_im);
  assign right_im = CONJ_B ? ~SUM_W'(re_im) : SUM_W'(re_im);

  // carry-select segments, because a plain adder of this width does not fit one stage
  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_re (
      .a(left_re),
      .b(right_re),
      .carry_in(!CONJ_B),
      .sum(total_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_im (
      .a(left_im),
      .b(right_im),
      .carry_in(CONJ_B),
      .sum(total_im)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      sum_re <= $signed(total_re);
      sum_im <= $signed(total_im);
    end
  end

  // round half up and saturate
  assign rounded_re = ROUND_W'(sum_re) + HALF;
  assign rounded_im = ROUND_W'(sum_im) + HALF;
  assign shifted_re = SHIFTED_W'(rounded_re >>> SHIFT);
  assign shifted_im = SHIFTED_W'(rounded_im >>> SHIFT);

  always_ff @(posedge clk) begin
    if (en) begin
      p_re <= OUT_W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(shifted_re), OUT_W));
      p_im <= OUT_W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(shifted_im), OUT_W));
    end
  end

endmodule
