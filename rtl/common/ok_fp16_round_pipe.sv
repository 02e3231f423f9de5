module ok_fp16_round_pipe
  import ok_fp16_pkg::*;
#(
    parameter int WINDOW_W   = 24,
    parameter int EXPONENT_W = 8
) (
    input  logic                         clk,
    input  logic                         en,
    input  fp16_kind_e                   kind,
    input  logic                         sign,
    input  logic signed [EXPONENT_W-1:0] exponent,
    input  logic        [  WINDOW_W-1:0] window,
    input  logic                         sticky,
    output logic        [          15:0] y
);

  localparam int FRAC_W = 10;
  localparam int SIG_W = FRAC_W + 1;
  localparam logic [14:0] INFINITY = 15'h7c00;
  localparam logic [15:0] QUIET_NAN = 16'h7e00;

  logic                         guard;
  logic                         below_guard;

  fp16_kind_e                   round_kind;
  logic                         round_sign;
  logic signed [EXPONENT_W-1:0] round_exponent;
  logic        [     SIG_W-1:0] round_kept;
  logic                         round_increment;
  logic        [          14:0] magnitude;

  // stage 1: the rounding decision, to nearest with ties to even
  assign guard = window[WINDOW_W-1-SIG_W];
  assign below_guard = |window[WINDOW_W-2-SIG_W:0] || sticky;

  always_ff @(posedge clk) begin
    if (en) begin
      round_kind <= kind;
      round_sign <= sign;
      round_exponent <= exponent;
      round_kept <= window[WINDOW_W-1-:SIG_W];
      round_increment <= guard && (below_guard || window[WINDOW_W-SIG_W]);
    end
  end

  // stage 2: round and pack. A clear hidden bit marks a subnormal, and a carry out of the
  // fraction moves into the exponent field.
  assign magnitude = round_exponent > EXPONENT_W'(30) ? INFINITY
      : {round_kept[FRAC_W] ? round_exponent[4:0] : 5'd0, round_kept[FRAC_W-1:0]}
      + 15'(round_increment);

  always_ff @(posedge clk) begin
    if (en) begin
      unique case (round_kind)
        FP16_NOT_A_NUMBER: y <= QUIET_NAN;
        FP16_INFINITE: y <= {round_sign, INFINITY};
        FP16_ZERO: y <= {round_sign, 15'd0};
        default: y <= {round_sign, magnitude};
      endcase
    end
  end

endmodule
