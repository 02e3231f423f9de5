module ok_eq_unpack
  import ok_pkg::*;
#(
    parameter int H_W = 16
) (
    input logic clk,
    input fp16c_t [NANT-1:0] channel,
    input logic two_ant,
    output logic signed [NANT-1:0][1:0][H_W-1:0] h,
    output logic [4:0] exponent
);

  localparam int PARTS = 2 * NANT;
  localparam int MANT_W = 11;
  localparam int EXP_W = 5;
  localparam int ALIGN = H_W - 1 - MANT_W;

  logic [PARTS-1:0] sign1;
  logic [MANT_W-1:0] mantissa1[PARTS];
  logic [EXP_W-1:0] part_exponent1[PARTS];
  logic [EXP_W-1:0] exponent1;

  // split each part, subnormals take exponent 1
  always_ff @(posedge clk) begin
    logic [FP16_W-1:0] part;
    logic [ EXP_W-1:0] field;
    logic [ EXP_W-1:0] largest;
    largest = EXP_W'(1);
    for (int p = 0; p < PARTS; p++) begin
      part = p[0] ? channel[p>>1].im : channel[p>>1].re;
      if (p >= 2 && !two_ant) begin
        part = '0;
      end
      field = part[14:10];
      sign1[p] <= part[15];
      mantissa1[p] <= {field != '0, part[9:0]};
      part_exponent1[p] <= field == '0 ? EXP_W'(1) : field;
      if (field > largest) begin
        largest = field;
      end
    end
    exponent1 <= largest;
  end

  // align every part to the largest exponent
  always_ff @(posedge clk) begin
    logic [H_W-1:0] magnitude;
    for (int p = 0; p < PARTS; p++) begin
      magnitude = (H_W'(mantissa1[p]) << ALIGN) >> (exponent1 - part_exponent1[p]);
      h[p>>1][p&1] <= sign1[p] ? -magnitude : magnitude;
    end
    exponent <= exponent1;
  end

endmodule
