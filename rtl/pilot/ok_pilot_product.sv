module ok_pilot_product #(
    parameter int A_W = 51,
    parameter int B_W = 27
) (
    input logic clk,
    input logic signed [A_W-1:0] a,
    input logic signed [B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int P_W = A_W + B_W;
  localparam int ROWS = B_W + 1;

  typedef logic [P_W-1:0] row_t;

  logic signed [A_W-1:0] a_held;
  logic signed [B_W-1:0] b_held;
  row_t sum_row;
  row_t carry_row;
  row_t sum_held;
  row_t carry_held;
  row_t total;

  always_ff @(posedge clk) begin
    a_held <= a;
    b_held <= b;
  end

  function automatic int rows_at(int level);
    int count;
    count = ROWS;
    for (int l = 0; l < level; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int levels();
    int level;
    level = 0;
    while (rows_at(level) > 2) level++;
    return level;
  endfunction

  localparam int LEVELS = levels();

  // rows of a times each bit of b, the sign bit of b with weight -2^(B_W-1), reduced by rows of
  // full adders to two words, so that only the last stage holds a carry chain
  always_comb begin
    row_t rows[ROWS];
    row_t reduced[ROWS];
    for (int i = 0; i < B_W - 1; i++) begin
      rows[i] = b_held[i] ? P_W'(a_held) << i : '0;
    end
    rows[B_W-1] = b_held[B_W-1] ? ~(P_W'(a_held) << (B_W - 1)) : '1;
    rows[B_W]   = P_W'(1);
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < ROWS; i++) begin
        reduced[i] = '0;
      end
      for (int group = 0; group < ROWS / 3; group++) begin
        if (3 * group + 2 < rows_at(level)) begin
          reduced[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
          reduced[2*group+1] = ((rows[3*group] & rows[3*group+1]) | (rows[3*group] & rows[3*group+2])
              | (rows[3*group+1] & rows[3*group+2])) << 1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (rows_at(level) % 3 > i) begin
          reduced[2*(rows_at(level)/3)+i] = rows[rows_at(level)-rows_at(level)%3+i];
        end
      end
      rows = reduced;
    end
    sum_row   = rows[0];
    carry_row = rows[1];
  end

  always_ff @(posedge clk) begin
    sum_held   <= sum_row;
    carry_held <= carry_row;
  end

  ok_segmented_adder #(
      .WIDTH(P_W)
  ) u_sum (
      .a(sum_held),
      .b(carry_held),
      .carry_in(1'b0),
      .sum(total)
  );

  always_ff @(posedge clk) begin
    product <= total;
  end

endmodule
