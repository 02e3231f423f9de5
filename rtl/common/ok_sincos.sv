module ok_sincos #(
    parameter int PHASE_BITS = 10,
    parameter int OUT_W = 16,
    parameter int FRAC = 14
) (
    input logic clk,
    input logic [PHASE_BITS-1:0] phase,
    output logic signed [OUT_W-1:0] cosine,
    output logic signed [OUT_W-1:0] sine
);

  localparam int QUARTER = 1 << (PHASE_BITS - 2);
  localparam int INDEX_W = PHASE_BITS - 2;

  typedef logic [FRAC:0] quarter_t[QUARTER];

  // sin over a quarter turn, rising from 0 and falling from the top, so that each table
  // has a power-of-two length and stays below the flop-array limit
  function automatic quarter_t quarter_table(bit falling);
    quarter_t table_value;
    real step;
    step = 2.0 * 3.14159265358979323846 / real'(4 * QUARTER);
    for (int i = 0; i < QUARTER; i++) begin
      table_value[i] = (FRAC + 1)
          '($rtoi(real'(1 << FRAC) * $sin(step * real'(falling ? QUARTER - i : i)) + 0.5));
    end
    return table_value;
  endfunction

  localparam quarter_t SINE_RISING = quarter_table(1'b0);
  localparam quarter_t SINE_FALLING = quarter_table(1'b1);

  logic [        1:0] quadrant;
  logic [INDEX_W-1:0] index;
  logic [     FRAC:0] rising;
  logic [     FRAC:0] falling;

  assign quadrant = phase[PHASE_BITS-1-:2];
  assign index = phase[INDEX_W-1:0];
  assign rising = SINE_RISING[index];
  assign falling = SINE_FALLING[index];

  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        sine   <= OUT_W'(rising);
        cosine <= OUT_W'(falling);
      end
      2'd1: begin
        sine   <= OUT_W'(falling);
        cosine <= -OUT_W'(rising);
      end
      2'd2: begin
        sine   <= -OUT_W'(rising);
        cosine <= -OUT_W'(falling);
      end
      default: begin
        sine   <= -OUT_W'(falling);
        cosine <= OUT_W'(rising);
      end
    endcase
  end

endmodule
