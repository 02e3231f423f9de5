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

  // the seeds stay below 2^15, so eight radix-4 digits hold them
  localparam int DIGITS = W / 2;

  typedef struct packed {
    logic [DIGITS-1:0] negative;
    logic [DIGITS-1:0] one;
    logic [DIGITS-1:0] two;
  } digits_t;

  function automatic digits_t seed_digits(logic [W-1:0] seed);
    digits_t digits;
    logic [W:0] bits;
    logic [2:0] triple;
    bits = {seed, 1'b0};
    for (int i = 0; i < DIGITS; i++) begin
      triple = bits[2*i+:3];
      {digits.negative[i], digits.one[i], digits.two[i]} = ok_pkg::booth_digit(triple);
    end
    return digits;
  endfunction

  logic [W-1:0] value1;
  digits_t seed1;
  digits_t seed2;
  digits_t seed3;
  logic [PRODUCT_W-1:0] product2;
  logic [ERROR_W-1:0] error3;

  // both products are positive, so the sign bit of the rows is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W:0] product;
  logic [PRODUCT_W+1:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRODUCT_W:0] refined4;

  // seed
  always_ff @(posedge clk) begin
    value1 <= value;
    seed1  <= seed_digits(SEED[value[FRAC-1-:SEED_BITS]]);
  end

  // one Newton step r (2 - m r)
  ok_booth_rows #(
      .X_W   (W + 1),
      .DIGITS(DIGITS)
  ) u_product (
      .x       ({1'b0, value1}),
      .negative(seed1.negative),
      .one     (seed1.one),
      .two     (seed1.two),
      .product (product)
  );

  always_ff @(posedge clk) begin
    seed2 <= seed1;
    product2 <= PRODUCT_W'(product);
  end

  always_ff @(posedge clk) begin
    logic [PRODUCT_W-1:0] error_full;
    seed3 <= seed2;
    error_full = (PRODUCT_W'(1) << (2 * FRAC + 1)) - product2;
    error3 <= ERROR_W'(error_full >> FRAC);
  end

  ok_booth_rows #(
      .X_W   (ERROR_W + 1),
      .DIGITS(DIGITS)
  ) u_refined (
      .x       ({1'b0, error3}),
      .negative(seed3.negative),
      .one     (seed3.one),
      .two     (seed3.two),
      .product (refined)
  );

  always_ff @(posedge clk) begin
    refined4 <= (PRODUCT_W + 1)'(refined);
  end

  assign recip = W'(refined4 >> FRAC);

endmodule
