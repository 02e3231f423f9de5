module ok_eq_unpack
  import ok_pkg::*;
#(
    parameter  int MANT_W  = 11,
    parameter  int SHIFT_W = 3,
    localparam int DIGITS  = (MANT_W + 1) / 2
) (
    input logic clk,
    input fp16c_t [NANT-1:0] channel,
    input logic two_ant,
    output logic [NANT-1:0][1:0][DIGITS-1:0] negative,
    output logic [NANT-1:0][1:0][DIGITS-1:0] one,
    output logic [NANT-1:0][1:0][DIGITS-1:0] two,
    output logic [NANT-1:0][1:0][MANT_W-1:0] magnitude,
    output logic [NANT-1:0][1:0][SHIFT_W-1:0] shift,
    output logic [4:0] exponent
);

  localparam int PARTS = 2 * NANT;
  localparam int EXP_W = 5;
  // the 16-bit part is the mantissa moved up by four bits before the alignment
  localparam int ALIGN = 4;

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

  // align every part to the largest exponent, as the mantissa times 2^shift, because a part never
  // holds more than the eleven bits of its mantissa, and give the signed mantissa as radix-4 digits,
  // whose signs are inverted for a negative part
  always_ff @(posedge clk) begin
    logic [EXP_W-1:0] distance;
    logic [MANT_W-1:0] aligned;
    logic [2*DIGITS:0] bits;
    logic [2:0] triple;
    booth_digit_t digit;
    for (int p = 0; p < PARTS; p++) begin
      distance = exponent1 - part_exponent1[p];
      if (distance <= EXP_W'(ALIGN)) begin
        aligned = mantissa1[p];
        shift[p>>1][p&1] <= SHIFT_W'(ALIGN - int'(distance));
      end else begin
        aligned = mantissa1[p] >> (distance - EXP_W'(ALIGN));
        shift[p>>1][p&1] <= '0;
      end
      magnitude[p>>1][p&1] <= aligned;
      bits = {(2 * DIGITS)'(aligned), 1'b0};
      for (int i = 0; i < DIGITS; i++) begin
        triple = bits[2*i+:3];
        digit  = booth_digit(triple);
        negative[p>>1][p&1][i] <= digit.negative ^ sign1[p];
        one[p>>1][p&1][i] <= digit.one;
        two[p>>1][p&1][i] <= digit.two;
      end
    end
    exponent <= exponent1;
  end

endmodule
