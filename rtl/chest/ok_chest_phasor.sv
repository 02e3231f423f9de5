module ok_chest_phasor #(
    parameter int PHASE_BITS = 11,
    parameter int PHASOR_W   = 16
) (
    input  logic                         clk,
    input  logic        [PHASE_BITS-1:0] phase,
    output logic signed [  PHASOR_W-1:0] cos_out,
    output logic signed [  PHASOR_W-1:0] sin_out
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

  assign quadrant = phase[PHASE_BITS-1-:2];
  assign offset = phase[QUARTER_BITS-1:0];
  assign near_index = {1'b0, offset};
  assign far_index = (QUARTER_BITS + 1)'(QUARTER) - near_index;
  assign near_value = COS_TABLE[near_index];
  assign far_value = COS_TABLE[far_index];
  assign near_signed = PHASOR_W'(near_value);
  assign far_signed = PHASOR_W'(far_value);

  // quadrant folding
  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cos_out <= near_signed;
        sin_out <= far_signed;
      end
      2'd1: begin
        cos_out <= -far_signed;
        sin_out <= near_signed;
      end
      2'd2: begin
        cos_out <= -near_signed;
        sin_out <= -far_signed;
      end
      default: begin
        cos_out <= far_signed;
        sin_out <= -near_signed;
      end
    endcase
  end

endmodule
