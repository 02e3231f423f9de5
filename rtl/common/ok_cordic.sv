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
  localparam int SEGMENT_W = 8;
  localparam int TABLE_W = 48;
  localparam int TABLE_SIZE = 40;
  localparam logic [XY_W-1:0] XY_HALF = XY_GUARD > 0 ? XY_W'(1) << (XY_GUARD - 1) : '0;
  localparam logic [Z_W-1:0] Z_HALF = ANGLE_GUARD > 0 ? Z_W'(1) << (ANGLE_GUARD - 1) : '0;
  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);

  // atan(2^-i) in turns, scaled by 2^48
  localparam logic [TABLE_W-1:0] ATAN_TABLE[TABLE_SIZE] = '{
      48'h200000000000,
      48'h12e4051d9df3,
      48'h09fb385b5ee4,
      48'h051111d41dde,
      48'h028b0d430e59,
      48'h0145d7e15904,
      48'h00a2f61e5c28,
      48'h00517c5511d4,
      48'h0028be5346d1,
      48'h00145f2ebb31,
      48'h000a2f980092,
      48'h000517cc14a8,
      48'h00028be60ce0,
      48'h000145f306c1,
      48'h0000a2f9836b,
      48'h0000517cc1b7,
      48'h000028be60dc,
      48'h0000145f306e,
      48'h00000a2f9837,
      48'h00000517cc1b,
      48'h0000028be60e,
      48'h00000145f307,
      48'h000000a2f983,
      48'h000000517cc2,
      48'h00000028be61,
      48'h000000145f30,
      48'h0000000a2f98,
      48'h0000000517cc,
      48'h000000028be6,
      48'h0000000145f3,
      48'h00000000a2fa,
      48'h00000000517d,
      48'h0000000028be,
      48'h00000000145f,
      48'h000000000a30,
      48'h000000000518,
      48'h00000000028c,
      48'h000000000146,
      48'h0000000000a3,
      48'h000000000051
  };

  // the table index never needs all 32 bits of int
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [Z_W-1:0] atan_step(int index);
    logic [TABLE_W:0] rounded;
    if (Z_W >= TABLE_W) begin
      return Z_W'(ATAN_TABLE[index]);
    end
    rounded = {1'b0, ATAN_TABLE[index]} + ((TABLE_W + 1)'(1) << (TABLE_W - Z_W - 1));
    return Z_W'(rounded >> (TABLE_W - Z_W));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  if (ITERATIONS > TABLE_SIZE || Z_W > TABLE_W) begin : g_range_error
    $error("ok_cordic supports at most 40 iterations and 48 angle bits");
  end

  logic signed [XY_W-1:0] stage_x       [ITERATIONS+1];
  logic signed [XY_W-1:0] stage_y       [ITERATIONS+1];
  logic        [ Z_W-1:0] stage_z       [ITERATIONS+1];
  logic                   stage_zero    [ITERATIONS+1];
  logic                   stage_valid   [ITERATIONS+1];
  logic signed [XY_W-1:0] x_wide;
  logic signed [XY_W-1:0] y_wide;
  logic signed [XY_W-1:0] x_negated;
  logic signed [XY_W-1:0] y_negated;
  logic        [ Z_W-1:0] angle_rounded;
  logic        [XY_W-1:0] mag_rounded;

  assign x_wide = XY_W'(x) <<< XY_GUARD;
  assign y_wide = XY_W'(y) <<< XY_GUARD;

  // every sum goes through a segmented adder, because a ripple carry across the datapath
  // does not fit one cycle
  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_negate_x (
      .a(~x_wide),
      .b('0),
      .carry_in(1'b1),
      .sum(x_negated)
  );

  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_negate_y (
      .a(~y_wide),
      .b('0),
      .carry_in(1'b1),
      .sum(y_negated)
  );

  // quadrant pre-rotation by half a turn into the right half plane
  always_ff @(posedge clk) begin
    if (en) begin
      if (x < 0) begin
        stage_x[0] <= x_negated;
        stage_y[0] <= y_negated;
        stage_z[0] <= HALF_TURN;
      end else begin
        stage_x[0] <= x_wide;
        stage_y[0] <= y_wide;
        stage_z[0] <= '0;
      end
      stage_zero[0] <= x == '0 && y == '0;
    end
  end

  // vectoring iterations, driving y towards zero
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    localparam logic [Z_W-1:0] STEP = atan_step(i);

    logic                   clockwise;
    logic signed [XY_W-1:0] x_shifted;
    logic signed [XY_W-1:0] y_shifted;
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic        [ Z_W-1:0] z_next;

    // y >= 0 turns clockwise. A subtraction adds the complement with a carry in.
    assign clockwise = !stage_y[i][XY_W-1];
    assign x_shifted = stage_x[i] >>> i;
    assign y_shifted = stage_y[i] >>> i;

    ok_segmented_adder #(
        .WIDTH(XY_W),
        .SEGMENT_W(SEGMENT_W)
    ) u_x (
        .a(stage_x[i]),
        .b(clockwise ? y_shifted : ~y_shifted),
        .carry_in(!clockwise),
        .sum(x_next)
    );

    ok_segmented_adder #(
        .WIDTH(XY_W),
        .SEGMENT_W(SEGMENT_W)
    ) u_y (
        .a(stage_y[i]),
        .b(clockwise ? ~x_shifted : x_shifted),
        .carry_in(clockwise),
        .sum(y_next)
    );

    ok_segmented_adder #(
        .WIDTH(Z_W),
        .SEGMENT_W(SEGMENT_W)
    ) u_z (
        .a(stage_z[i]),
        .b(clockwise ? STEP : ~STEP),
        .carry_in(!clockwise),
        .sum(z_next)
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
