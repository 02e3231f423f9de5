module ok_eq_recip #(
    parameter int W = 16
) (
    input logic clk,
    input logic [W-1:0] value,
    output logic [W-1:0] recip
);

  localparam int SEED_BITS = 6;
  localparam int SEEDS = 1 << SEED_BITS;
  localparam int FRAC = W - 1;
  localparam int PRODUCT_W = 2 * W;
  localparam int ERROR_W = W + 1;

  typedef logic [W-1:0] seed_table_t[SEEDS];

  // 1 / midpoint of each input interval, rounded
  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    longint numerator;
    longint denominator;
    int midpoint;
    for (int i = 0; i < SEEDS; i++) begin
      midpoint = 2 * (SEEDS + i) + 1;
      numerator = longint'(1) << (FRAC + SEED_BITS + 1);
      denominator = longint'(midpoint);
      table_value[i] = W'((2 * numerator / denominator + 1) >> 1);
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = seed_table();

  logic [        W-1:0] value1;
  logic [        W-1:0] seed1;
  logic [        W-1:0] seed2;
  logic [PRODUCT_W-1:0] product2;
  logic [        W-1:0] seed3;
  logic [  ERROR_W-1:0] error3;
  logic [  PRODUCT_W:0] refined4;

  // seed
  always_ff @(posedge clk) begin
    value1 <= value;
    seed1  <= SEED[value[FRAC-1-:SEED_BITS]];
  end

  // one Newton step r (2 - m r)
  always_ff @(posedge clk) begin
    seed2 <= seed1;
    product2 <= PRODUCT_W'(value1) * PRODUCT_W'(seed1);
  end

  always_ff @(posedge clk) begin
    logic [PRODUCT_W-1:0] error_full;
    seed3 <= seed2;
    error_full = (PRODUCT_W'(1) << (2 * FRAC + 1)) - product2;
    error3 <= ERROR_W'(error_full >> FRAC);
  end

  always_ff @(posedge clk) begin
    refined4 <= (PRODUCT_W + 1)'(seed3) * (PRODUCT_W + 1)'(error3);
  end

  assign recip = W'(refined4 >> FRAC);

endmodule
