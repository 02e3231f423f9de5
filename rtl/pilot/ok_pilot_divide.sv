module ok_pilot_divide #(
    parameter int NUM_W = 40,
    parameter int DEN_W = 18,
    parameter int BITS  = 2,
    parameter int SKIP  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic narrow,
    input logic signed [NUM_W-1:0] dividend,
    input logic signed [DEN_W-1:0] divisor,
    output logic busy,
    output logic signed [NUM_W-1:0] quotient
);

  localparam int STEPS = NUM_W / BITS;
  localparam int STEP_W = $clog2(STEPS + 1);

  logic [STEP_W-1:0] steps;
  logic negative;
  logic [NUM_W-1:0] bits;
  logic [DEN_W-1:0] magnitude;
  logic [DEN_W-1:0] remainder;

  // restoring division of the magnitudes, BITS quotient bits a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      steps <= '0;
    end else begin
      if (start) begin
        busy  <= 1'b1;
        steps <= narrow ? STEP_W'(STEPS - SKIP / BITS) : STEP_W'(STEPS);
      end else if (busy) begin
        steps <= steps - 1'b1;
        if (steps == STEP_W'(1)) begin
          busy <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [  DEN_W:0] trial;
    logic [DEN_W-1:0] partial;
    logic [NUM_W-1:0] shifted;
    if (start) begin
      negative <= (dividend < 0) != (divisor < 0);
      // a narrow dividend has SKIP leading zero bits, so their steps are left out
      bits <= (dividend < 0 ? -dividend : dividend) << (narrow ? SKIP : 0);
      magnitude <= divisor < 0 ? -divisor : divisor;
      remainder <= '0;
    end else if (busy) begin
      partial = remainder;
      shifted = bits;
      for (int i = 0; i < BITS; i++) begin
        trial = {partial, shifted[NUM_W-1]};
        if (magnitude != '0 && trial >= {1'b0, magnitude}) begin
          partial = DEN_W'(trial - {1'b0, magnitude});
          shifted = {shifted[NUM_W-2:0], 1'b1};
        end else begin
          partial = DEN_W'(trial);
          shifted = {shifted[NUM_W-2:0], 1'b0};
        end
      end
      remainder <= partial;
      bits <= shifted;
    end
  end

  assign quotient = negative ? -bits : bits;

endmodule
