module ok_regs_recip
  import ok_pkg::*;
#(
    parameter int unsigned DIVISOR_W = NDATA_W
) (
    input  logic                 clk,
    input  logic                 load,
    input  logic                 step,
    input  logic [DIVISOR_W-1:0] divisor,
    output logic [  RECIP_W-1:0] recip
);

  // floor(2^RECIP_W / divisor) needs one bit more than the rounded result
  localparam int unsigned QUOTIENT_W = RECIP_W + 1;

  logic [DIVISOR_W-1:0] remainder;
  logic [QUOTIENT_W-1:0] quotient;
  logic leading_one;
  logic [DIVISOR_W:0] trial;
  logic fits;

  // restoring division of 2^RECIP_W, one quotient bit a step
  assign trial = {remainder, leading_one};
  assign fits  = trial >= {1'b0, divisor};

  always_ff @(posedge clk) begin
    if (load) begin
      remainder <= '0;
      quotient <= '0;
      leading_one <= 1'b1;
    end else if (step) begin
      remainder <= fits ? DIVISOR_W'(trial - {1'b0, divisor}) : DIVISOR_W'(trial);
      quotient <= {quotient[QUOTIENT_W-2:0], fits};
      leading_one <= 1'b0;
    end
  end

  // round half up: floor(2^(RECIP_W-1) / d + 1/2) = (floor(2^RECIP_W / d) + 1) / 2
  assign recip = RECIP_W'((quotient + 1'b1) >> 1);

endmodule
