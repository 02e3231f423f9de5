module ok_pilot_recip #(
    parameter int VALUE_W = 37,
    parameter int RECIPROCAL_W = 26
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [VALUE_W-1:0] value,
    output logic busy,
    output logic [RECIPROCAL_W-1:0] recip
);

  localparam int STEPS = RECIPROCAL_W / 2;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int REMAINDER_W = VALUE_W + 1;

  logic [STEP_W-1:0] steps;
  logic [VALUE_W-1:0] divisor;
  logic [REMAINDER_W-1:0] remainder;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      steps <= '0;
    end else if (start) begin
      busy  <= 1'b1;
      steps <= STEP_W'(STEPS);
    end else if (busy) begin
      steps <= steps - 1'b1;
      busy  <= steps != STEP_W'(1);
    end
  end

  // restoring division of 2^(VALUE_W + RECIPROCAL_W - 2) by a value in [2^(VALUE_W-1), 2^VALUE_W),
  // two quotient bits a cycle, starting from the remainder 2^(VALUE_W-2)
  always_ff @(posedge clk) begin
    logic [ REMAINDER_W-1:0] partial;
    logic [RECIPROCAL_W-1:0] quotient;
    if (start) begin
      divisor <= value;
      remainder <= REMAINDER_W'(1) << (VALUE_W - 2);
      recip <= '0;
    end else if (busy) begin
      partial  = remainder;
      quotient = recip;
      for (int i = 0; i < 2; i++) begin
        partial = partial << 1;
        if (partial >= {1'b0, divisor}) begin
          partial  = partial - {1'b0, divisor};
          quotient = {quotient[RECIPROCAL_W-2:0], 1'b1};
        end else begin
          quotient = {quotient[RECIPROCAL_W-2:0], 1'b0};
        end
      end
      remainder <= partial;
      recip <= quotient;
    end
  end

endmodule
