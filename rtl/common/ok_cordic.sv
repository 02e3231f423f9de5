module ok_cordic #(
    parameter  int IN_W        = 16,
    parameter  int ANGLE_W     = 16,
    parameter  int ITERATIONS  = 16,
    parameter  int XY_GUARD    = 4,
    parameter  int ANGLE_GUARD = 4,
    // read by users to align their own pipelines
    /* verilator lint_off UNUSEDPARAM */
    localparam int LATENCY     = ITERATIONS + 2
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      en,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] x,
    input  logic signed [   IN_W-1:0] y,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] angle,
    output logic        [     IN_W:0] mag
);

  localparam int XY_W = IN_W + 2 + XY_GUARD;
  localparam int Z_W = ANGLE_W + ANGLE_GUARD;
  localparam int INDEX_W = $clog2(ITERATIONS + 1);
  localparam int SEGMENT_W = 8;
  localparam int MAX_ITERATIONS = 40;
  localparam int MAX_Z_W = 48;
  localparam logic [XY_W-1:0] XY_HALF = XY_GUARD > 0 ? XY_W'(1) << (XY_GUARD - 1) : '0;
  localparam logic [Z_W-1:0] Z_HALF = ANGLE_GUARD > 0 ? Z_W'(1) << (ANGLE_GUARD - 1) : '0;

  if (ITERATIONS > MAX_ITERATIONS || Z_W > MAX_Z_W) begin : g_range_error
    $error("ok_cordic supports at most 40 iterations and 48 angle bits");
  end

  logic signed [XY_W-1:0] stage_x       [ITERATIONS+1];
  logic signed [XY_W-1:0] stage_y       [ITERATIONS+1];
  logic        [ Z_W-1:0] stage_z       [ITERATIONS+1];
  logic                   stage_zero    [ITERATIONS+1];
  logic                   stage_valid   [ITERATIONS+1];
  logic signed [XY_W-1:0] x_start;
  logic signed [XY_W-1:0] y_start;
  logic        [ Z_W-1:0] z_start;
  logic                   zero_start;
  logic        [ Z_W-1:0] angle_rounded;
  logic        [XY_W-1:0] mag_rounded;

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

  always_ff @(posedge clk) begin
    if (en) begin
      stage_x[0] <= x_start;
      stage_y[0] <= y_start;
      stage_z[0] <= z_start;
      stage_zero[0] <= zero_start;
    end
  end

  // vectoring iterations, driving y towards zero
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic        [ Z_W-1:0] z_next;

    ok_cordic_iteration #(
        .XY_W(XY_W),
        .Z_W(Z_W),
        .INDEX_W(INDEX_W),
        .SEGMENT_W(SEGMENT_W)
    ) u_iteration (
        .x(stage_x[i]),
        .y(stage_y[i]),
        .z(stage_z[i]),
        .index(INDEX_W'(i)),
        .x_next(x_next),
        .y_next(y_next),
        .z_next(z_next)
    );

    always_ff @(posedge clk) begin
      if (en) begin
        stage_x[i+1] <= x_next;
        stage_y[i+1] <= y_next;
        stage_z[i+1] <= z_next;
        stage_zero[i+1] <= stage_zero[i];
      end
    end
  end

  // valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i <= ITERATIONS; i++) begin
        stage_valid[i] <= 1'b0;
      end
      out_valid <= 1'b0;
    end else if (en) begin
      stage_valid[0] <= in_valid;
      for (int i = 0; i < ITERATIONS; i++) begin
        stage_valid[i+1] <= stage_valid[i];
      end
      out_valid <= stage_valid[ITERATIONS];
    end
  end

  // round half up to the output widths
  ok_segmented_adder #(
      .WIDTH(Z_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_round_angle (
      .a(stage_z[ITERATIONS]),
      .b(Z_HALF),
      .carry_in(1'b0),
      .sum(angle_rounded)
  );

  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_round_mag (
      .a(stage_x[ITERATIONS]),
      .b(XY_HALF),
      .carry_in(1'b0),
      .sum(mag_rounded)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      angle <= stage_zero[ITERATIONS] ? '0 : ANGLE_W'(angle_rounded >> ANGLE_GUARD);
      mag   <= (IN_W + 1)'(mag_rounded >> XY_GUARD);
    end
  end

endmodule
