module ok_framer_angle #(
    parameter int IN_W    = 18,
    parameter int ANGLE_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] x,
    input  logic signed [   IN_W-1:0] y,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int ITERATIONS = 16;
  localparam int STEP_W = $clog2(ITERATIONS);
  localparam int XY_GUARD = 4;
  localparam int ANGLE_GUARD = 4;
  localparam int XY_W = IN_W + 2 + XY_GUARD;
  localparam int Z_W = ANGLE_W + ANGLE_GUARD;
  // narrower than in ok_cordic, because the variable shift ahead of the adders adds four levels
  localparam int SEGMENT_W = 4;
  localparam logic [Z_W-1:0] Z_HALF = Z_W'(1) << (ANGLE_GUARD - 1);

  logic signed [XY_W-1:0] x_start;
  logic signed [XY_W-1:0] y_start;
  logic [Z_W-1:0] z_start;
  logic zero_start;
  logic signed [XY_W-1:0] x_now;
  logic signed [XY_W-1:0] y_now;
  logic [Z_W-1:0] z_now;
  logic signed [XY_W-1:0] x_next;
  logic signed [XY_W-1:0] y_next;
  logic [Z_W-1:0] z_next;
  logic zero;
  logic busy;
  logic done;
  logic [STEP_W-1:0] step;

  // quadrant pre-rotation
  ok_cordic_prerotate #(
      .IN_W(IN_W),
      .XY_GUARD(XY_GUARD),
      .Z_W(Z_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_prerotate (
      .x(x),
      .y(y),
      .x_start(x_start),
      .y_start(y_start),
      .z_start(z_start),
      .zero(zero_start)
  );

  // one vectoring iteration, indexed by the count
  ok_cordic_iteration #(
      .XY_W(XY_W),
      .Z_W(Z_W),
      .INDEX_W(STEP_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_iteration (
      .x(x_now),
      .y(y_now),
      .z(z_now),
      .index(step),
      .x_next(x_next),
      .y_next(y_next),
      .z_next(z_next)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_now <= x_start;
      y_now <= y_start;
      z_now <= z_start;
      zero  <= zero_start;
    end else if (busy) begin
      x_now <= x_next;
      y_now <= y_next;
      z_now <= z_next;
    end
  end

  // iteration count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      step <= '0;
      out_valid <= 1'b0;
    end else begin
      done <= busy && step == STEP_W'(ITERATIONS - 1);
      out_valid <= done;
      if (in_valid) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        busy <= step != STEP_W'(ITERATIONS - 1);
        step <= step + 1'b1;
      end
    end
  end

  // round half up to the output width
  logic [Z_W-1:0] angle_rounded;

  ok_segmented_adder #(
      .WIDTH(Z_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_round_angle (
      .a(z_now),
      .b(Z_HALF),
      .carry_in(1'b0),
      .sum(angle_rounded)
  );

  always_ff @(posedge clk) begin
    if (done) begin
      angle <= zero ? '0 : ANGLE_W'(angle_rounded >> ANGLE_GUARD);
    end
  end

endmodule
