module ok_frontend_dc
  import ok_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       sample_valid,
    input  logic signed [SAMPLE_W-1:0] sample,
    input  logic                       freeze,
    input  logic                       enable,
    input  logic        [         3:0] shift,
    output logic signed [SAMPLE_W-1:0] result
);

  localparam int FRAC = 16;
  localparam int DC_W = SAMPLE_W + FRAC;
  localparam int ERROR_W = DC_W + 1;
  localparam int ROUND_W = ERROR_W + 1;
  localparam int WHOLE_W = ROUND_W - FRAC;
  localparam logic signed [ROUND_W-1:0] HALF = ROUND_W'(1) <<< (FRAC - 1);
  localparam logic signed [WHOLE_W-1:0] SAMPLE_MAX = WHOLE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [WHOLE_W-1:0] SAMPLE_MIN = -SAMPLE_MAX - 1;

  logic signed [   DC_W-1:0] dc;
  logic signed [ERROR_W-1:0] error;
  logic                      error_valid;
  logic                      error_freeze;
  logic signed [WHOLE_W-1:0] whole;

  // difference to the running estimate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
    end else begin
      error_valid <= sample_valid;
    end
  end

  // a sample that comes with the estimate disabled sees zero, also while the cleared estimate is pending
  always_ff @(posedge clk) begin
    if (sample_valid) begin
      error <= (ERROR_W'(sample) <<< FRAC) - (enable ? ERROR_W'(dc) : ERROR_W'(0));
      error_freeze <= freeze;
    end
  end

  // round half up and saturate
  assign whole = WHOLE_W'((ROUND_W'(error) + HALF) >>> FRAC);

  always_ff @(posedge clk) begin
    if (error_valid) begin
      if (whole > SAMPLE_MAX) begin
        result <= SAMPLE_MAX[SAMPLE_W-1:0];
      end else if (whole < SAMPLE_MIN) begin
        result <= SAMPLE_MIN[SAMPLE_W-1:0];
      end else begin
        result <= whole[SAMPLE_W-1:0];
      end
    end
  end

  // leaky integrator
  // the sum is taken modulo 2^DC_W, which is exact because the estimate always lies between its
  // old value and the new sample
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      dc <= '0;
    end else if (error_valid && !error_freeze) begin
      dc <= dc + DC_W'(error >>> shift);
    end
  end

endmodule
