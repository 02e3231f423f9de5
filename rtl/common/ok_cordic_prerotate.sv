module ok_cordic_prerotate #(
    parameter  int IN_W      = 16,
    parameter  int XY_GUARD  = 4,
    parameter  int Z_W       = 20,
    parameter  int SEGMENT_W = 8,
    localparam int XY_W      = IN_W + 2 + XY_GUARD
) (
    input  logic signed [IN_W-1:0] x,
    input  logic signed [IN_W-1:0] y,
    output logic signed [XY_W-1:0] x_start,
    output logic signed [XY_W-1:0] y_start,
    output logic        [ Z_W-1:0] z_start,
    output logic                   zero
);

  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);

  logic signed [XY_W-1:0] x_wide;
  logic signed [XY_W-1:0] y_wide;
  logic signed [XY_W-1:0] x_negated;
  logic signed [XY_W-1:0] y_negated;

  assign x_wide = XY_W'(x) <<< XY_GUARD;
  assign y_wide = XY_W'(y) <<< XY_GUARD;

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

  // half a turn into the right half plane
  assign x_start = x < 0 ? x_negated : x_wide;
  assign y_start = x < 0 ? y_negated : y_wide;
  assign z_start = x < 0 ? HALF_TURN : '0;
  assign zero    = x == '0 && y == '0;

endmodule
