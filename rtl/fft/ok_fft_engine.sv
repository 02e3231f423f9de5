module ok_fft_engine
  import ok_pkg::*;
  import ok_fft_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                adv,
    input  logic  [LOG2N_W-1:0] log2n,
    input  dero_t               in_sample,
    input  logic                in_flag,
    output bin_t                out_bin,
    output logic                out_flag,
    output logic                ready
);

  // one bit above the input because a 16-bit complex sample reaches sqrt(2) of full scale once
  // rotated, so no twiddle product ever saturates
  localparam int P4_W = ENGINE_IN_W + 1;
  localparam int P3_W = P4_W + 2;
  localparam int P2_W = P3_W + 2;
  localparam int P1_W = P2_W + 2;
  localparam int P0_W = P1_W + 2;
  localparam int TAIL_W = P0_W + 2;
  localparam int LAST_W = TAIL_W + 1;
  localparam int ROUND_W = LAST_W + 1;
  localparam int SHIFT_W = 3;

  logic odd;
  logic entry4;
  logic entry3;
  logic entry2;
  logic [SHIFT_W-1:0] shift;
  logic p4_ready;
  logic p3_ready;

  logic signed [P3_W-1:0] p4_re;
  logic signed [P3_W-1:0] p4_im;
  logic signed [P3_W-1:0] p4_tw_re;
  logic signed [P3_W-1:0] p4_tw_im;
  logic p4_flag;
  logic p4_tw_flag;
  logic signed [P3_W-1:0] p3_in_re;
  logic signed [P3_W-1:0] p3_in_im;
  logic p3_in_flag;
  logic signed [P2_W-1:0] p3_re;
  logic signed [P2_W-1:0] p3_im;
  logic signed [P2_W-1:0] p3_tw_re;
  logic signed [P2_W-1:0] p3_tw_im;
  logic p3_flag;
  logic p3_tw_flag;
  logic signed [P2_W-1:0] p2_in_re;
  logic signed [P2_W-1:0] p2_in_im;
  logic p2_in_flag;
  logic signed [P1_W-1:0] p2_re;
  logic signed [P1_W-1:0] p2_im;
  logic signed [P1_W-1:0] p2_tw_re;
  logic signed [P1_W-1:0] p2_tw_im;
  logic p2_flag;
  logic p2_tw_flag;
  logic signed [P0_W-1:0] p1_re;
  logic signed [P0_W-1:0] p1_im;
  logic signed [P0_W-1:0] p1_tw_re;
  logic signed [P0_W-1:0] p1_tw_im;
  logic p1_flag;
  logic p1_tw_flag;
  logic signed [TAIL_W-1:0] p0_re;
  logic signed [TAIL_W-1:0] p0_im;
  logic signed [TAIL_W-1:0] p0_tw_re;
  logic signed [TAIL_W-1:0] p0_tw_im;
  logic p0_flag;
  logic p0_tw_flag;
  logic signed [LAST_W-1:0] tail_re;
  logic signed [LAST_W-1:0] tail_im;
  logic tail_flag;
  logic signed [LAST_W-1:0] last_re;
  logic signed [LAST_W-1:0] last_im;
  logic last_flag;
  logic signed [ROUND_W-1:0] round_re;
  logic signed [ROUND_W-1:0] round_im;
  logic round_flag;

  // only the twiddled outputs of the first four pairs go on
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pairs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_pairs = ^{p4_re, p4_im, p4_flag, p3_re, p3_im, p3_flag, p2_re, p2_im, p2_flag,
                          p1_re, p1_im, p1_flag};

  // size decode
  assign odd = log2n[0];
  assign entry4 = log2n >= LOG2N_W'(10);
  assign entry3 = log2n == LOG2N_W'(8) || log2n == LOG2N_W'(9);
  assign entry2 = log2n <= LOG2N_W'(7);
  assign shift = SHIFT_W'(log2n >> 1);
  assign ready = p4_ready && p3_ready;

  // pairs
  ok_fft_pair #(
      .SPAN      (2048),
      .IN_W      (P4_W),
      .FIRST_RAM (1'b1),
      .SECOND_RAM(1'b1)
  ) u_pair4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .adv          (adv),
      .odd          (odd),
      .in_re        (P4_W'(in_sample.re)),
      .in_im        (P4_W'(in_sample.im)),
      .in_flag      (in_flag && entry4),
      .out_re       (p4_re),
      .out_im       (p4_im),
      .out_flag     (p4_flag),
      .twiddled_re  (p4_tw_re),
      .twiddled_im  (p4_tw_im),
      .twiddled_flag(p4_tw_flag),
      .ready        (p4_ready)
  );

  assign p3_in_re   = entry3 ? P3_W'(in_sample.re) : p4_tw_re;
  assign p3_in_im   = entry3 ? P3_W'(in_sample.im) : p4_tw_im;
  assign p3_in_flag = entry3 ? in_flag : p4_tw_flag;

  ok_fft_pair #(
      .SPAN      (512),
      .IN_W      (P3_W),
      .FIRST_RAM (1'b1),
      .SECOND_RAM(1'b1)
  ) u_pair3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .adv          (adv),
      .odd          (odd),
      .in_re        (p3_in_re),
      .in_im        (p3_in_im),
      .in_flag      (p3_in_flag),
      .out_re       (p3_re),
      .out_im       (p3_im),
      .out_flag     (p3_flag),
      .twiddled_re  (p3_tw_re),
      .twiddled_im  (p3_tw_im),
      .twiddled_flag(p3_tw_flag),
      .ready        (p3_ready)
  );

  assign p2_in_re   = entry2 ? P2_W'(in_sample.re) : p3_tw_re;
  assign p2_in_im   = entry2 ? P2_W'(in_sample.im) : p3_tw_im;
  assign p2_in_flag = entry2 ? in_flag : p3_tw_flag;

  ok_fft_pair #(
      .SPAN      (128),
      .IN_W      (P2_W),
      .FIRST_RAM (1'b0),
      .SECOND_RAM(1'b0)
  ) u_pair2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .adv          (adv),
      .odd          (odd),
      .in_re        (p2_in_re),
      .in_im        (p2_in_im),
      .in_flag      (p2_in_flag),
      .out_re       (p2_re),
      .out_im       (p2_im),
      .out_flag     (p2_flag),
      .twiddled_re  (p2_tw_re),
      .twiddled_im  (p2_tw_im),
      .twiddled_flag(p2_tw_flag),
      /* verilator lint_off PINCONNECTEMPTY */
      .ready        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ok_fft_pair #(
      .SPAN      (32),
      .IN_W      (P1_W),
      .FIRST_RAM (1'b0),
      .SECOND_RAM(1'b0)
  ) u_pair1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .adv          (adv),
      .odd          (odd),
      .in_re        (p2_tw_re),
      .in_im        (p2_tw_im),
      .in_flag      (p2_tw_flag),
      .out_re       (p1_re),
      .out_im       (p1_im),
      .out_flag     (p1_flag),
      .twiddled_re  (p1_tw_re),
      .twiddled_im  (p1_tw_im),
      .twiddled_flag(p1_tw_flag),
      /* verilator lint_off PINCONNECTEMPTY */
      .ready        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ok_fft_pair #(
      .SPAN      (8),
      .IN_W      (P0_W),
      .FIRST_RAM (1'b0),
      .SECOND_RAM(1'b0)
  ) u_pair0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .adv          (adv),
      .odd          (odd),
      .in_re        (p1_tw_re),
      .in_im        (p1_tw_im),
      .in_flag      (p1_tw_flag),
      .out_re       (p0_re),
      .out_im       (p0_im),
      .out_flag     (p0_flag),
      .twiddled_re  (p0_tw_re),
      .twiddled_im  (p0_tw_im),
      .twiddled_flag(p0_tw_flag),
      /* verilator lint_off PINCONNECTEMPTY */
      .ready        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // trailing radix-2 stage for odd powers of two
  ok_fft_butterfly #(
      .DELAY   (1),
      .IN_W    (TAIL_W),
      .VARIABLE(1'b0),
      .ROTATE  (1'b0),
      .USE_RAM (1'b0)
  ) u_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .adv     (adv),
      .odd     (1'b1),
      .in_re   (p0_tw_re),
      .in_im   (p0_tw_im),
      .in_flag (p0_tw_flag),
      .out_re  (tail_re),
      .out_im  (tail_im),
      .out_flag(tail_flag),
      /* verilator lint_off PINCONNECTEMPTY */
      .ready   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign last_re   = odd ? tail_re : LAST_W'(p0_re);
  assign last_im   = odd ? tail_im : LAST_W'(p0_im);
  assign last_flag = odd ? tail_flag : p0_flag;

  // output scaling, add half an output step then shift and saturate
  always_ff @(posedge clk) begin
    if (adv) begin
      round_re   <= ROUND_W'(last_re) + (ROUND_W'(1) <<< (shift - 1'b1));
      round_im   <= ROUND_W'(last_im) + (ROUND_W'(1) <<< (shift - 1'b1));
      out_bin.re <= BIN_W'(saturate(SATURATE_W'(round_re >>> shift), BIN_W));
      out_bin.im <= BIN_W'(saturate(SATURATE_W'(round_im >>> shift), BIN_W));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      round_flag <= 1'b0;
      out_flag   <= 1'b0;
    end else if (adv) begin
      round_flag <= last_flag;
      out_flag   <= round_flag;
    end
  end

endmodule
