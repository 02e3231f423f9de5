module ok_cordic_iteration #(
    parameter int XY_W      = 22,
    parameter int Z_W       = 20,
    parameter int INDEX_W   = 4,
    parameter int SEGMENT_W = 8
) (
    input  logic signed [   XY_W-1:0] x,
    input  logic signed [   XY_W-1:0] y,
    input  logic        [    Z_W-1:0] z,
    input  logic        [INDEX_W-1:0] index,
    output logic signed [   XY_W-1:0] x_next,
    output logic signed [   XY_W-1:0] y_next,
    output logic        [    Z_W-1:0] z_next
);

  localparam int TABLE_W = 48;
  localparam int TABLE_SIZE = 40;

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
  function automatic logic [Z_W-1:0] atan_step(int entry);
    logic [TABLE_W:0] rounded;
    if (Z_W >= TABLE_W) begin
      return Z_W'(ATAN_TABLE[entry]);
    end
    rounded = {1'b0, ATAN_TABLE[entry]} + ((TABLE_W + 1)'(1) << (TABLE_W - Z_W - 1));
    return Z_W'(rounded >> (TABLE_W - Z_W));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  if (Z_W > TABLE_W) begin : g_range_error
    $error("ok_cordic_iteration supports at most 48 angle bits");
  end

  logic                   clockwise;
  logic signed [XY_W-1:0] x_shifted;
  logic signed [XY_W-1:0] y_shifted;
  logic        [ Z_W-1:0] step;

  // y >= 0 turns clockwise. A subtraction adds the complement with a carry in.
  assign clockwise = !y[XY_W-1];
  assign x_shifted = x >>> index;
  assign y_shifted = y >>> index;
  assign step      = atan_step(int'(index));

  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_x (
      .a(x),
      .b(clockwise ? y_shifted : ~y_shifted),
      .carry_in(!clockwise),
      .sum(x_next)
  );

  ok_segmented_adder #(
      .WIDTH(XY_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_y (
      .a(y),
      .b(clockwise ? ~x_shifted : x_shifted),
      .carry_in(clockwise),
      .sum(y_next)
  );

  ok_segmented_adder #(
      .WIDTH(Z_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_z (
      .a(z),
      .b(clockwise ? step : ~step),
      .carry_in(!clockwise),
      .sum(z_next)
  );

endmodule
