module ok_fft_butterfly #(
    parameter int DELAY = 1024,
    parameter int IN_W = 16,
    parameter bit VARIABLE = 1'b1,
    parameter bit ROTATE = 1'b0,
    parameter bit USE_RAM = 1'b0,
    localparam int OUT_W = IN_W + 1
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
    output logic                    ready
);

  import ok_fft_pkg::*;

  localparam int LOG_DELAY = $clog2(DELAY);
  localparam int WORD_W = 2 * OUT_W;

  logic        [POSITION_W-1:0] count;
  logic        [POSITION_W-1:0] position;
  logic        [POSITION_W-1:0] delay;
  logic                         combine;
  logic                         turn;
  logic signed [     OUT_W-1:0] x_re;
  logic signed [     OUT_W-1:0] x_im;
  logic signed [     OUT_W-1:0] held_re;
  logic signed [     OUT_W-1:0] held_im;
  logic        [    WORD_W-1:0] line_in;
  logic        [    WORD_W-1:0] line_out;

  // position in the block, restarted by the flag of its first sample
  assign position = in_flag ? '0 : count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= POSITION_IDLE;
    end else if (adv) begin
      count <= position == POSITION_IDLE ? POSITION_IDLE : position + 1'b1;
    end
  end

  if (VARIABLE) begin : g_variable
    assign delay   = odd ? POSITION_W'(DELAY) : POSITION_W'(DELAY / 2);
    assign combine = odd ? position[LOG_DELAY] : position[LOG_DELAY-1];
    if (ROTATE) begin : g_rotate
      assign turn = combine && (odd ? position[LOG_DELAY+1] : position[LOG_DELAY]);
    end else begin : g_straight
      assign turn = 1'b0;
    end
  end else begin : g_fixed
    assign delay   = POSITION_W'(DELAY);
    assign combine = position[LOG_DELAY];
    if (ROTATE) begin : g_rotate
      assign turn = combine && position[LOG_DELAY+1];
    end else begin : g_straight
      assign turn = 1'b0;
    end
  end

  // multiply by -j ahead of the second butterfly of a pair
  always_comb begin
    if (turn) begin
      x_re = OUT_W'(in_im);
      x_im = -OUT_W'(in_re);
    end else begin
      x_re = OUT_W'(in_re);
      x_im = OUT_W'(in_im);
    end
  end

  assign held_re = line_out[WORD_W-1:OUT_W];
  assign held_im = line_out[OUT_W-1:0];
  assign line_in = combine ? {held_re - x_re, held_im - x_im} : {x_re, x_im};

  if (USE_RAM) begin : g_ram
    ok_fft_delay_ram #(
        .DEPTH(DELAY),
        .WIDTH(WORD_W)
    ) u_line (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .adv        (adv),
        .full_length(odd || !VARIABLE),
        .wr_data    (line_in),
        .rd_data    (line_out),
        .ready      (ready)
    );
  end else begin : g_reg
    ok_fft_delay_reg #(
        .DEPTH   (DELAY),
        .WIDTH   (WORD_W),
        .VARIABLE(VARIABLE)
    ) u_line (
        .clk        (clk),
        .adv        (adv),
        .full_length(odd || !VARIABLE),
        .wr_data    (line_in),
        .rd_data    (line_out)
    );
    assign ready = 1'b1;
  end

  // output register
  always_ff @(posedge clk) begin
    if (adv) begin
      out_re <= combine ? held_re + x_re : held_re;
      out_im <= combine ? held_im + x_im : held_im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_flag <= 1'b0;
    end else if (adv) begin
      out_flag <= position == delay;
    end
  end

endmodule
