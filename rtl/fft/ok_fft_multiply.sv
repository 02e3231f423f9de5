module ok_fft_multiply #(
    parameter int A_W   = 18,
    parameter int B_W   = 16,
    parameter int OUT_W = 18,
    parameter int SHIFT = 14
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

  localparam int LOW_W = B_W / 2;
  localparam int HIGH_W = B_W - LOW_W;
  localparam int HIGH_PRODUCT_W = A_W + HIGH_W;
  localparam int LOW_PRODUCT_W = A_W + LOW_W + 1;
  localparam int PRODUCT_W = A_W + B_W;
  localparam int SUM_W = PRODUCT_W + 1;

  typedef struct packed {
    logic signed [HIGH_PRODUCT_W-1:0] high;
    logic signed [LOW_PRODUCT_W-1:0]  low;
  } partial_t;

  partial_t re_re;
  partial_t im_im;
  partial_t re_im;
  partial_t im_re;
  logic signed [PRODUCT_W-1:0] full_re_re;
  logic signed [PRODUCT_W-1:0] full_im_im;
  logic signed [PRODUCT_W-1:0] full_re_im;
  logic signed [PRODUCT_W-1:0] full_im_re;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  function automatic partial_t split(logic signed [A_W-1:0] a, logic signed [B_W-1:0] b);
    partial_t result;
    result.high = a * $signed(b[B_W-1:LOW_W]);
    result.low  = a * $signed({1'b0, b[LOW_W-1:0]});
    return result;
  endfunction

  // the wide products are split across two stages to meet the clock at the slow corner
  always_ff @(posedge clk) begin
    if (en) begin
      re_re <= split(a_re, b_re);
      im_im <= split(a_im, b_im);
      re_im <= split(a_re, b_im);
      im_re <= split(a_im, b_re);
    end
  end

  // joins and sums in carry-select segments, because plain adders of these widths miss the clock
  partial_t parts[4];
  logic [PRODUCT_W-1:0] joined[4];
  logic [SUM_W-1:0] total_re;
  logic [SUM_W-1:0] total_im;

  assign parts[0] = re_re;
  assign parts[1] = im_im;
  assign parts[2] = re_im;
  assign parts[3] = im_re;

  for (genvar p = 0; p < 4; p++) begin : g_join
    ok_segmented_adder #(
        .WIDTH(PRODUCT_W)
    ) u_join (
        .a(PRODUCT_W'(parts[p].high) <<< LOW_W),
        .b(PRODUCT_W'(parts[p].low)),
        .carry_in(1'b0),
        .sum(joined[p])
    );
  end

  always_ff @(posedge clk) begin
    if (en) begin
      full_re_re <= $signed(joined[0]);
      full_im_im <= $signed(joined[1]);
      full_re_im <= $signed(joined[2]);
      full_im_re <= $signed(joined[3]);
    end
  end

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_re (
      .a(SUM_W'(full_re_re)),
      .b(~SUM_W'(full_im_im)),
      .carry_in(1'b1),
      .sum(total_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W)
  ) u_sum_im (
      .a(SUM_W'(full_im_re)),
      .b(SUM_W'(full_re_im)),
      .carry_in(1'b0),
      .sum(total_im)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      sum_re <= $signed(total_re);
      sum_im <= $signed(total_im);
    end
  end

  // round half up and saturate
  ok_fft_round #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT)
  ) u_round (
      .clk(clk),
      .en(en),
      .in_re(sum_re),
      .in_im(sum_im),
      .negate_im(1'b0),
      .p_re(p_re),
      .p_im(p_im)
  );

endmodule
