module ok_fft_round #(
    parameter int IN_W  = 35,
    parameter int OUT_W = 18,
    parameter int SHIFT = 14
) (
    input  logic                    clk,
    input  logic                    en,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    input  logic                    negate_im,
    output logic signed [OUT_W-1:0] p_re,
    output logic signed [OUT_W-1:0] p_im
);

  localparam int ROUND_W = IN_W + 1;
  localparam int SHIFTED_W = ROUND_W - SHIFT;
  localparam logic [ROUND_W-1:0] HALF = ROUND_W'(1) << (SHIFT - 1);

  logic [ROUND_W-1:0] rounded_re;
  logic [ROUND_W-1:0] rounded_im;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  if (SHIFTED_W > ok_pkg::SATURATE_W || OUT_W > ok_pkg::SATURATE_W) begin : g_width_error
    $error("ok_fft_round saturates values and outputs of at most ok_pkg::SATURATE_W bits");
  end

  // round half up, a negated part as ~x + 1 inside the rounding sum
  ok_segmented_adder #(
      .WIDTH(ROUND_W)
  ) u_round_re (
      .a(ROUND_W'(in_re)),
      .b(HALF),
      .carry_in(1'b0),
      .sum(rounded_re)
  );

  ok_segmented_adder #(
      .WIDTH(ROUND_W)
  ) u_round_im (
      .a(negate_im ? ~ROUND_W'(in_im) : ROUND_W'(in_im)),
      .b(HALF),
      .carry_in(negate_im),
      .sum(rounded_im)
  );

  assign shifted_re = SHIFTED_W'($signed(rounded_re) >>> SHIFT);
  assign shifted_im = SHIFTED_W'($signed(rounded_im) >>> SHIFT);

  // saturate
  always_ff @(posedge clk) begin
    if (en) begin
      p_re <= OUT_W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(shifted_re), OUT_W));
      p_im <= OUT_W'(ok_pkg::saturate(ok_pkg::SATURATE_W'(shifted_im), OUT_W));
    end
  end

endmodule
