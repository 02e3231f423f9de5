module ok_chest_phasor #(
    parameter int PHASE_BITS = 11,
    parameter int PHASOR_W   = 16
) (
    input  logic                         clk,
    input  logic        [PHASE_BITS-1:0] phase,
    output logic signed [  PHASOR_W-1:0] cos_out,
    output logic signed [  PHASOR_W-1:0] sum_out,
    output logic signed [  PHASOR_W-1:0] diff_out
);

  localparam int QUARTER_BITS = PHASE_BITS - 2;
  localparam int QUARTER = 1 << QUARTER_BITS;
  localparam int ENTRIES = QUARTER + 1;
  localparam int TABLE_W = PHASOR_W - 1;
  localparam real UNIT = 16384.0;
  localparam real PI = 3.14159265358979323846;

  typedef logic [TABLE_W-1:0] table_t[ENTRIES];

  function automatic table_t build_table();
    table_t result;
    for (int r = 0; r < ENTRIES; r++) begin
      result[r] = TABLE_W'($rtoi($floor(UNIT * $cos(PI * r / (2.0 * QUARTER)) + 0.5)));
    end
    return result;
  endfunction

  localparam table_t COS_TABLE = build_table();

  logic        [             1:0] quadrant;
  logic        [QUARTER_BITS-1:0] offset;
  logic        [  QUARTER_BITS:0] near_index;
  logic        [  QUARTER_BITS:0] far_index;
  logic        [     TABLE_W-1:0] near_value;
  logic        [     TABLE_W-1:0] far_value;
  logic signed [    PHASOR_W-1:0] near_signed;
  logic signed [    PHASOR_W-1:0] far_signed;
  logic signed [      PHASOR_W:0] both;
  logic signed [      PHASOR_W:0] apart;

  assign quadrant = phase[PHASE_BITS-1-:2];
  assign offset = phase[QUARTER_BITS-1:0];
  assign near_index = {1'b0, offset};
  assign far_index = (QUARTER_BITS + 1)'(QUARTER) - near_index;
  assign near_value = COS_TABLE[near_index];
  assign far_value = COS_TABLE[far_index];
  assign near_signed = PHASOR_W'(near_value);
  assign far_signed = PHASOR_W'(far_value);
  // |cos| + |sin| stays below 2^15, so the sum and difference are kept in PHASOR_W bits
  assign both = (PHASOR_W + 1)'(near_signed) + (PHASOR_W + 1)'(far_signed);
  assign apart = (PHASOR_W + 1)'(near_signed) - (PHASOR_W + 1)'(far_signed);

  // quadrant folding
  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cos_out  <= near_signed;
        sum_out  <= PHASOR_W'(both);
        diff_out <= PHASOR_W'(apart);
      end
      2'd1: begin
        cos_out  <= -far_signed;
        sum_out  <= PHASOR_W'(apart);
        diff_out <= PHASOR_W'(-both);
      end
      2'd2: begin
        cos_out  <= -near_signed;
        sum_out  <= PHASOR_W'(-both);
        diff_out <= PHASOR_W'(-apart);
      end
      default: begin
        cos_out  <= far_signed;
        sum_out  <= PHASOR_W'(-apart);
        diff_out <= PHASOR_W'(both);
      end
    endcase
  end

endmodule
