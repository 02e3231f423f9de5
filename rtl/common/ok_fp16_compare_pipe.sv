module ok_fp16_compare_pipe (
    input  logic        clk,
    input  logic        en,
    input  logic [15:0] a,
    input  logic [15:0] b,
    output logic        less,
    output logic        equal,
    output logic        greater,
    output logic        unordered
);

  localparam logic [4:0] EXP_MAX = 5'd31;

  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic magnitude_greater;
  logic a_above;

  assign a_nan = a[14:10] == EXP_MAX && a[9:0] != '0;
  assign b_nan = b[14:10] == EXP_MAX && b[9:0] != '0;
  assign both_zero = a[14:0] == '0 && b[14:0] == '0;
  assign magnitude_greater = a[14:0] > b[14:0];

  // sign and magnitude order, with +0 equal to -0
  always_comb begin
    if (a[15] != b[15]) begin
      a_above = !a[15];
    end else if (a[15]) begin
      a_above = b[14:0] > a[14:0];
    end else begin
      a_above = magnitude_greater;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      unordered <= a_nan || b_nan;
      equal <= !a_nan && !b_nan && (a == b || both_zero);
      greater <= !a_nan && !b_nan && !both_zero && a != b && a_above;
      less <= !a_nan && !b_nan && !both_zero && a != b && !a_above;
    end
  end

endmodule
