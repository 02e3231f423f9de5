module ok_fft_pair #(
    parameter int SPAN = 2048,
    parameter int IN_W = 16,
    parameter bit FIRST_RAM = 1'b0,
    parameter bit SECOND_RAM = 1'b0,
    localparam int MID_W = IN_W + 1,
    localparam int OUT_W = IN_W + 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    adv,
    input  logic                    odd,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    input  logic                    in_flag,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im,
    output logic                    out_flag,
    output logic signed [OUT_W-1:0] twiddled_re,
    output logic signed [OUT_W-1:0] twiddled_im,
    output logic                    twiddled_flag,
    output logic                    ready
);

  logic signed [MID_W-1:0] mid_re;
  logic signed [MID_W-1:0] mid_im;
  logic                    mid_flag;
  logic                    first_ready;
  logic                    second_ready;

  assign ready = first_ready && second_ready;

  ok_fft_butterfly #(
      .DELAY   (SPAN / 2),
      .IN_W    (IN_W),
      .VARIABLE(1'b1),
      .ROTATE  (1'b0),
      .USE_RAM (FIRST_RAM)
  ) u_first (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .adv     (adv),
      .odd     (odd),
      .in_re   (in_re),
      .in_im   (in_im),
      .in_flag (in_flag),
      .out_re  (mid_re),
      .out_im  (mid_im),
      .out_flag(mid_flag),
      .ready   (first_ready)
  );

  ok_fft_butterfly #(
      .DELAY   (SPAN / 4),
      .IN_W    (MID_W),
      .VARIABLE(1'b1),
      .ROTATE  (1'b1),
      .USE_RAM (SECOND_RAM)
  ) u_second (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .adv     (adv),
      .odd     (odd),
      .in_re   (mid_re),
      .in_im   (mid_im),
      .in_flag (mid_flag),
      .out_re  (out_re),
      .out_im  (out_im),
      .out_flag(out_flag),
      .ready   (second_ready)
  );

  ok_fft_twiddle #(
      .SPAN (SPAN),
      .WIDTH(OUT_W)
  ) u_twiddle (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .adv     (adv),
      .odd     (odd),
      .in_re   (out_re),
      .in_im   (out_im),
      .in_flag (out_flag),
      .out_re  (twiddled_re),
      .out_im  (twiddled_im),
      .out_flag(twiddled_flag)
  );

endmodule
