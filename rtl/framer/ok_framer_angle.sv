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
  localparam int TABLE_W = 48;
  localparam logic [Z_W-1:0] Z_HALF = Z_W'(1) << (ANGLE_GUARD - 1);
  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);

  // atan(2^-i) in turns, scaled by 2^48, the first entries of the table of ok_cordic
  localparam logic [TABLE_W-1:0] ATAN_TABLE[ITERATIONS] = '{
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
      48'h0000517cc1b7
  };

  function automatic logic [Z_W-1:0] atan_step(logic [STEP_W-1:0] index);
    logic [TABLE_W:0] rounded;
    rounded = {1'b0, ATAN_TABLE[index]} + ((TABLE_W + 1)'(1) << (TABLE_W - Z_W - 1));
    return Z_W'(rounded >> (TABLE_W - Z_W));
  endfunction

  logic signed [XY_W-1:0] x_wide;
  logic signed [XY_W-1:0] y_wide;
  logic signed [XY_W-1:0] x_negated;
  logic signed [XY_W-1:0] y_negated;
  logic signed [XY_W-1:0] x_now;
  logic signed [XY_W-1:0] y_now;
  logic [Z_W-1:0] z_now;
  logic zero;
  logic busy;
  logic done;
  logic [STEP_W-1:0] step;

  assign x_wide = XY_W'(x) <<< XY_GUARD;
  assign y_wide = XY_W'(y) <<< XY_GUARD;

  // pre-rotation by half a turn into the right half plane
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

  // one vectoring iteration, reused with the shift and the step of its count
  logic clockwise;
  logic signed [XY_W-1:0] x_shifted;
  logic signed [XY_W-1:0] y_shifted;
  logic [Z_W-1:0] angle_step;
  logic signed [XY_W-1:0] x_next;
  logic signed [XY_W-1:0] y_next;
  logic [Z_W-1:0] z_next;

  assign clockwise  = !y_now[XY_W-1];
  assign x_shifted  = x_now >>> step;
  assign y_shifted  = y_now >>> step;
  assign angle_step = atan_step(step);

  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_x (
      .a(x_now),
      .b(clockwise ? y_shifted : ~y_shifted),
      .carry_in(!clockwise),
      .sum(x_next)
  );

  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_y (
      .a(y_now),
      .b(clockwise ? ~x_shifted : x_shifted),
      .carry_in(clockwise),
      .sum(y_next)
  );

  ok_segmented_adder #(
      .WIDTH(Z_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_z (
      .a(z_now),
      .b(clockwise ? angle_step : ~angle_step),
      .carry_in(!clockwise),
      .sum(z_next)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_now <= x < 0 ? x_negated : x_wide;
      y_now <= x < 0 ? y_negated : y_wide;
      z_now <= x < 0 ? HALF_TURN : '0;
      zero  <= x == '0 && y == '0;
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
