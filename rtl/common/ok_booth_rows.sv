module ok_booth_rows #(
    parameter  int X_W    = 19,
    parameter  int DIGITS = 9,
    localparam int OUT_W  = X_W + 2 * DIGITS
) (
    input  logic signed [   X_W-1:0] x,
    input  logic        [DIGITS-1:0] negative,
    input  logic        [DIGITS-1:0] one,
    input  logic        [DIGITS-1:0] two,
    output logic signed [ OUT_W-1:0] product
);

  localparam int ROW_W = X_W + 1;

  // a row's sign bit is inverted and the constant pays it back, so no row is sign extended
  function automatic logic [OUT_W-1:0] sign_constant();
    logic [OUT_W-1:0] total;
    total = '0;
    for (int i = 0; i < DIGITS; i++) begin
      total = total - (OUT_W'(1) << (2 * i + ROW_W - 1));
    end
    return total;
  endfunction

  localparam logic [OUT_W-1:0] SIGN_CONSTANT = sign_constant();

  always_comb begin
    logic [ROW_W-1:0] row;
    logic [OUT_W-1:0] total;
    total = SIGN_CONSTANT;
    for (int i = 0; i < DIGITS; i++) begin
      if (one[i]) begin
        row = ROW_W'(x);
      end else if (two[i]) begin
        row = ROW_W'(x) << 1;
      end else begin
        row = '0;
      end
      if (negative[i]) begin
        row = ~row;
      end
      row[ROW_W-1] = !row[ROW_W-1];
      total = total + (OUT_W'(row) << (2 * i)) + (OUT_W'(negative[i]) << (2 * i));
    end
    product = $signed(total);
  end

endmodule
